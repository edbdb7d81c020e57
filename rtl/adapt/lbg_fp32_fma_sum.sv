// Front of the binary32 FMA, stages 1 to 8: operands unpacked and classified, subnormal a
// and b normalized, the significand product formed from four 12x12 partial products, c
// aligned in the sum window, and the magnitude and sign of the sum taken from three 25-bit
// chunks that compute both carry-ins. The special result rides along for the round stages.
module lbg_fp32_fma_sum
  import lbg_adapt_pkg::*;
#(
    parameter int unsigned WindowWidth  = 75,
    parameter int unsigned NormWidth    = 80,
    parameter int unsigned ExpCalcWidth = 12
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  lbg_fma_req_t                    req,
    output logic                            sum_round_valid,
    output logic         [ FmaTagWidth-1:0] sum_round_tag,
    output logic         [ WindowWidth-1:0] sum_round_magnitude,
    output logic         [   NormWidth-1:0] sum_round_marker,
    output logic                            sum_round_sticky,
    output logic signed  [ExpCalcWidth-1:0] sum_round_window_exp,
    output logic                            sum_round_sign,
    output logic                            sum_round_special,
    output lbg_fp32_t                       sum_round_special_value
);

  // Formats
  localparam int unsigned ExpWidth = 8;
  localparam int unsigned FractionWidth = 23;
  localparam int unsigned MantWidth = FractionWidth + 1;
  localparam int unsigned HalfWidth = MantWidth / 2;
  localparam int unsigned PartWidth = 2 * HalfWidth;
  localparam int unsigned MidWidth = PartWidth + 1;
  localparam int unsigned CountWidth = 5;
  localparam int unsigned AlignWidth = 7;
  localparam int unsigned FineWidth = 4;
  localparam int unsigned GroupWidth = 16;

  // Sum window: product in bits 0..47, addend at most AddendTop bits above it
  localparam int unsigned AddendTop = 50;
  localparam int unsigned ChunkWidth = 25;
  localparam int unsigned Chunks = WindowWidth / ChunkWidth;

  // With a and b normalized, window bit 74 has the biased exponent ea + eb - 99 and c is
  // shifted ea + eb - ec - 100 bits down from its top position
  localparam logic signed [ExpCalcWidth-1:0] AlignBias = ExpCalcWidth'(100);
  localparam logic signed [ExpCalcWidth-1:0] WindowBias = ExpCalcWidth'(99);
  localparam logic signed [ExpCalcWidth-1:0] TinyLimit = ExpCalcWidth'(2);
  localparam logic signed [ExpCalcWidth-1:0] AlignMax = ExpCalcWidth'((1 << AlignWidth) - 1);
  localparam logic signed [ExpCalcWidth-1:0] MarkerTop = ExpCalcWidth'(NormWidth);

  localparam logic [Fp32Width-1:0] DefaultNan = 32'h7FC0_0000;
  localparam logic [Fp32Width-2:0] Infinity = 31'h7F80_0000;

  // Leading zeros of a nonzero significand
  function automatic logic [CountWidth-1:0] mant_lead(input logic [MantWidth-1:0] value);
    logic [FineWidth-1:0] high;
    logic [          3:0] low;
    high = lead_zeros_16(value[MantWidth-1-:GroupWidth]);
    low  = lead_zeros_8(value[7:0]);
    if (value[MantWidth-1-:GroupWidth] != '0) begin
      mant_lead = {1'b0, high};
    end else begin
      mant_lead = 5'd16 + {1'b0, low};
    end
  endfunction

  function automatic logic [MantWidth-1:0] reverse(input logic [MantWidth-1:0] value);
    for (int i = 0; i < MantWidth; i++) begin
      reverse[i] = value[MantWidth-1-i];
    end
  endfunction

  // Stage 1: request
  logic                        valid_q1;
  logic      [FmaTagWidth-1:0] tag_q1;
  lbg_fp32_t                   a_q1;
  lbg_fp32_t                   b_q1;
  lbg_fp32_t                   c_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= req.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req.valid) begin
      tag_q1 <= req.tag;
      a_q1   <= req.a;
      b_q1   <= req.b;
      c_q1   <= req.c;
    end
  end

  // Stage 2: unpack and classify
  logic                 sign_a_d2;
  logic                 sign_b_d2;
  logic                 sign_c_d2;
  logic                 exp_zero_a_d2;
  logic                 exp_zero_b_d2;
  logic                 exp_zero_c_d2;
  logic                 exp_ones_a_d2;
  logic                 exp_ones_b_d2;
  logic                 exp_ones_c_d2;
  logic                 frac_zero_a_d2;
  logic                 frac_zero_b_d2;
  logic                 frac_zero_c_d2;
  logic [MantWidth-1:0] mant_a_d2;
  logic [MantWidth-1:0] mant_b_d2;
  logic [MantWidth-1:0] mant_c_d2;
  logic [ ExpWidth-1:0] exp_a_d2;
  logic [ ExpWidth-1:0] exp_b_d2;
  logic [ ExpWidth-1:0] exp_c_d2;

  assign sign_a_d2      = a_q1[Fp32Width-1];
  assign sign_b_d2      = b_q1[Fp32Width-1];
  assign sign_c_d2      = c_q1[Fp32Width-1];
  assign exp_zero_a_d2  = a_q1[Fp32Width-2-:ExpWidth] == '0;
  assign exp_zero_b_d2  = b_q1[Fp32Width-2-:ExpWidth] == '0;
  assign exp_zero_c_d2  = c_q1[Fp32Width-2-:ExpWidth] == '0;
  assign exp_ones_a_d2  = a_q1[Fp32Width-2-:ExpWidth] == '1;
  assign exp_ones_b_d2  = b_q1[Fp32Width-2-:ExpWidth] == '1;
  assign exp_ones_c_d2  = c_q1[Fp32Width-2-:ExpWidth] == '1;
  assign frac_zero_a_d2 = a_q1[FractionWidth-1:0] == '0;
  assign frac_zero_b_d2 = b_q1[FractionWidth-1:0] == '0;
  assign frac_zero_c_d2 = c_q1[FractionWidth-1:0] == '0;
  assign mant_a_d2      = {!exp_zero_a_d2, a_q1[FractionWidth-1:0]};
  assign mant_b_d2      = {!exp_zero_b_d2, b_q1[FractionWidth-1:0]};
  assign mant_c_d2      = {!exp_zero_c_d2, c_q1[FractionWidth-1:0]};

  // A subnormal operand has the exponent of the smallest normal
  assign exp_a_d2       = exp_zero_a_d2 ? ExpWidth'(1) : a_q1[Fp32Width-2-:ExpWidth];
  assign exp_b_d2       = exp_zero_b_d2 ? ExpWidth'(1) : b_q1[Fp32Width-2-:ExpWidth];
  assign exp_c_d2       = exp_zero_c_d2 ? ExpWidth'(1) : c_q1[Fp32Width-2-:ExpWidth];

  logic                           valid_q2;
  logic        [ FmaTagWidth-1:0] tag_q2;
  logic                           sign_p_q2;
  logic                           sign_c_q2;
  logic        [   MantWidth-1:0] mant_a_q2;
  logic        [   MantWidth-1:0] mant_b_q2;
  logic        [   MantWidth-1:0] mant_c_q2;
  logic        [  CountWidth-1:0] lead_a_q2;
  logic        [  CountWidth-1:0] lead_b_q2;
  logic        [  CountWidth-1:0] trail_c_q2;
  logic signed [ExpCalcWidth-1:0] exp_window_q2;
  logic signed [ExpCalcWidth-1:0] exp_align_q2;
  logic signed [ExpCalcWidth-1:0] exp_c_top_q2;
  logic                           nan_q2;
  logic                           invalid_q2;
  logic                           prod_inf_q2;
  logic                           prod_zero_q2;
  logic                           inf_c_q2;
  logic                           zero_c_q2;
  lbg_fp32_t                      c_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      tag_q2 <= tag_q1;
      sign_p_q2 <= sign_a_d2 ^ sign_b_d2;
      sign_c_q2 <= sign_c_d2;
      mant_a_q2 <= mant_a_d2;
      mant_b_q2 <= mant_b_d2;
      mant_c_q2 <= mant_c_d2;
      lead_a_q2 <= mant_lead(mant_a_d2);
      lead_b_q2 <= mant_lead(mant_b_d2);
      trail_c_q2 <= mant_lead(reverse(mant_c_d2));
      exp_window_q2 <= ExpCalcWidth'(exp_a_d2) + ExpCalcWidth'(exp_b_d2) - WindowBias;
      exp_align_q2 <= ExpCalcWidth'(exp_a_d2) + ExpCalcWidth'(exp_b_d2) -
          ExpCalcWidth'(exp_c_d2) - AlignBias;
      exp_c_top_q2 <= ExpCalcWidth'(exp_c_d2) + ExpCalcWidth'(1);
      nan_q2 <= (exp_ones_a_d2 && !frac_zero_a_d2) || (exp_ones_b_d2 && !frac_zero_b_d2) ||
          (exp_ones_c_d2 && !frac_zero_c_d2);
      invalid_q2 <= (exp_ones_a_d2 && frac_zero_a_d2 && exp_zero_b_d2 && frac_zero_b_d2) ||
          (exp_ones_b_d2 && frac_zero_b_d2 && exp_zero_a_d2 && frac_zero_a_d2);
      prod_inf_q2 <= (exp_ones_a_d2 && frac_zero_a_d2) || (exp_ones_b_d2 && frac_zero_b_d2);
      prod_zero_q2 <= (exp_zero_a_d2 && frac_zero_a_d2) || (exp_zero_b_d2 && frac_zero_b_d2);
      inf_c_q2 <= exp_ones_c_d2 && frac_zero_c_d2;
      zero_c_q2 <= exp_zero_c_d2 && frac_zero_c_d2;
      c_q2 <= c_q1;
    end
  end

  // Stage 3: normalize a and b, window exponent and alignment
  logic signed [ExpCalcWidth-1:0] lead_ab_d3;
  logic signed [ExpCalcWidth-1:0] align_raw_d3;
  logic signed [ExpCalcWidth-1:0] window_d3;
  logic                           frame_c_d3;
  logic                           special_d3;
  lbg_fp32_t                      special_value_d3;

  assign lead_ab_d3 = ExpCalcWidth'(lead_a_q2) + ExpCalcWidth'(lead_b_q2);
  assign align_raw_d3 = exp_align_q2 - lead_ab_d3;
  assign window_d3 = exp_window_q2 - lead_ab_d3;

  // An addend far above the product keeps the top position and sets the window exponent
  assign frame_c_d3 = !zero_c_q2 && align_raw_d3 <= 0;

  always_comb begin
    special_d3 = 1'b1;
    if (nan_q2 || invalid_q2 || (prod_inf_q2 && inf_c_q2 && sign_p_q2 != sign_c_q2)) begin
      special_value_d3 = DefaultNan;
    end else if (prod_inf_q2) begin
      special_value_d3 = {sign_p_q2, Infinity};
    end else if (inf_c_q2) begin
      special_value_d3 = c_q2;
    end else if (prod_zero_q2 && zero_c_q2) begin
      special_value_d3 = {sign_p_q2 && sign_c_q2, 31'd0};
    end else if (prod_zero_q2) begin
      special_value_d3 = c_q2;
    end else begin
      special_d3 = 1'b0;
      special_value_d3 = {sign_p_q2, 31'd0};
    end
  end

  logic                           valid_q3;
  logic        [ FmaTagWidth-1:0] tag_q3;
  logic        [   HalfWidth-1:0] mant_a_high_q3;
  logic        [   HalfWidth-1:0] mant_a_low_q3;
  logic        [   HalfWidth-1:0] mant_b_high_q3;
  logic        [   HalfWidth-1:0] mant_b_low_q3;
  logic        [   MantWidth-1:0] mant_c_q3;
  logic        [  AlignWidth-1:0] sticky_limit_q3;
  logic        [  AlignWidth-1:0] align_q3;
  logic signed [ExpCalcWidth-1:0] window_exp_q3;
  logic                           zero_c_q3;
  logic                           eff_sub_q3;
  logic                           sign_p_q3;
  logic                           sign_c_q3;
  logic                           special_q3;
  logic                           tiny_q3;
  lbg_fp32_t                      special_value_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q3 <= 1'b0;
    end else begin
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      tag_q3 <= tag_q2;
      {mant_a_high_q3, mant_a_low_q3} <= mant_a_q2 << lead_a_q2;
      {mant_b_high_q3, mant_b_low_q3} <= mant_b_q2 << lead_b_q2;
      mant_c_q3 <= mant_c_q2;
      // Bits of c fall below the window when the alignment passes 50 plus its trailing zeros
      sticky_limit_q3 <= AlignWidth'(AddendTop) + AlignWidth'(trail_c_q2);
      if (frame_c_d3) begin
        align_q3 <= '0;
      end else if (align_raw_d3 > AlignMax) begin
        align_q3 <= '1;
      end else begin
        align_q3 <= align_raw_d3[AlignWidth-1:0];
      end
      window_exp_q3 <= frame_c_d3 ? exp_c_top_q2 : window_d3;
      zero_c_q3 <= zero_c_q2;
      eff_sub_q3 <= sign_p_q2 ^ sign_c_q2;
      sign_p_q3 <= sign_p_q2;
      sign_c_q3 <= sign_c_q2;
      special_q3 <= special_d3;
      // With no addend, a product below the window's reach rounds to a signed zero
      tiny_q3 <= zero_c_q2 && window_d3 < TinyLimit;
      special_value_q3 <= special_value_d3;
    end
  end

  // Stage 4: partial products and coarse alignment of c
  logic [WindowWidth-1:0] addend_top_d4;

  assign addend_top_d4 = {1'b0, mant_c_q3, AddendTop'(0)};

  logic                           valid_q4;
  logic        [ FmaTagWidth-1:0] tag_q4;
  logic        [   PartWidth-1:0] part_hh_q4;
  logic        [   PartWidth-1:0] part_hl_q4;
  logic        [   PartWidth-1:0] part_lh_q4;
  logic        [   PartWidth-1:0] part_ll_q4;
  logic        [ WindowWidth-1:0] addend_q4;
  logic        [  AlignWidth-1:0] align_q4;
  logic        [  AlignWidth-1:0] sticky_limit_q4;
  logic                           zero_c_q4;
  logic signed [ExpCalcWidth-1:0] window_exp_q4;
  logic                           eff_sub_q4;
  logic                           sign_p_q4;
  logic                           sign_c_q4;
  logic                           special_q4;
  lbg_fp32_t                      special_value_q4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q4 <= 1'b0;
    end else begin
      valid_q4 <= valid_q3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q3) begin
      tag_q4 <= tag_q3;
      part_hh_q4 <= mant_a_high_q3 * mant_b_high_q3;
      part_hl_q4 <= mant_a_high_q3 * mant_b_low_q3;
      part_lh_q4 <= mant_a_low_q3 * mant_b_high_q3;
      part_ll_q4 <= mant_a_low_q3 * mant_b_low_q3;
      addend_q4 <= addend_top_d4 >> {align_q3[AlignWidth-1:FineWidth], FineWidth'(0)};
      align_q4 <= align_q3;
      sticky_limit_q4 <= sticky_limit_q3;
      zero_c_q4 <= zero_c_q3;
      window_exp_q4 <= window_exp_q3;
      eff_sub_q4 <= eff_sub_q3;
      sign_p_q4 <= sign_p_q3;
      sign_c_q4 <= sign_c_q3;
      special_q4 <= special_q3 || tiny_q3;
      special_value_q4 <= special_value_q3;
    end
  end

  // Stage 5: middle partial products, fine alignment, inversion for a subtraction
  logic [WindowWidth-1:0] aligned_d5;

  assign aligned_d5 = addend_q4 >> align_q4[FineWidth-1:0];

  logic                           valid_q5;
  logic        [ FmaTagWidth-1:0] tag_q5;
  logic        [   PartWidth-1:0] part_hh_q5;
  logic        [   PartWidth-1:0] part_ll_q5;
  logic        [    MidWidth-1:0] part_mid_q5;
  logic        [ WindowWidth-1:0] addend_q5;
  logic                           sticky_q5;
  logic signed [ExpCalcWidth-1:0] window_exp_q5;
  logic                           eff_sub_q5;
  logic                           sign_p_q5;
  logic                           sign_c_q5;
  logic                           special_q5;
  lbg_fp32_t                      special_value_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q5 <= 1'b0;
    end else begin
      valid_q5 <= valid_q4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q4) begin
      tag_q5 <= tag_q4;
      part_hh_q5 <= part_hh_q4;
      part_ll_q5 <= part_ll_q4;
      part_mid_q5 <= MidWidth'(part_hl_q4) + MidWidth'(part_lh_q4);
      addend_q5 <= eff_sub_q4 ? ~aligned_d5 : aligned_d5;
      sticky_q5 <= !zero_c_q4 && align_q4 > sticky_limit_q4;
      window_exp_q5 <= window_exp_q4;
      eff_sub_q5 <= eff_sub_q4;
      sign_p_q5 <= sign_p_q4;
      sign_c_q5 <= sign_c_q4;
      special_q5 <= special_q4;
      special_value_q5 <= special_value_q4;
    end
  end

  // Stage 6: carry-save compression of {hh, ll}, mid << 12 and the addend
  logic [WindowWidth-1:0] csa_x_d6;
  logic [WindowWidth-1:0] csa_y_d6;
  logic [WindowWidth-1:0] csa_major_d6;

  assign csa_x_d6 = WindowWidth'({part_hh_q5, part_ll_q5});
  assign csa_y_d6 = WindowWidth'({part_mid_q5, HalfWidth'(0)});
  assign csa_major_d6 = (csa_x_d6 & csa_y_d6) | (csa_x_d6 & addend_q5) | (csa_y_d6 & addend_q5);

  logic                           valid_q6;
  logic        [ FmaTagWidth-1:0] tag_q6;
  logic        [ WindowWidth-1:0] csa_sum_q6;
  logic        [ WindowWidth-1:0] csa_carry_q6;
  logic                           csa_out_q6;
  logic                           sticky_q6;
  logic signed [ExpCalcWidth-1:0] window_exp_q6;
  logic                           eff_sub_q6;
  logic                           sign_p_q6;
  logic                           sign_c_q6;
  logic                           special_q6;
  lbg_fp32_t                      special_value_q6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q6 <= 1'b0;
    end else begin
      valid_q6 <= valid_q5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q5) begin
      tag_q6 <= tag_q5;
      csa_sum_q6 <= csa_x_d6 ^ csa_y_d6 ^ addend_q5;
      csa_carry_q6 <= {csa_major_d6[WindowWidth-2:0], 1'b0};
      csa_out_q6 <= csa_major_d6[WindowWidth-1];
      sticky_q6 <= sticky_q5;
      window_exp_q6 <= window_exp_q5;
      eff_sub_q6 <= eff_sub_q5;
      sign_p_q6 <= sign_p_q5;
      sign_c_q6 <= sign_c_q5;
      special_q6 <= special_q5;
      special_value_q6 <= special_value_q5;
    end
  end

  // Stage 7: chunk sums with carry-in 0 and 1
  logic                                           valid_q7;
  logic        [ FmaTagWidth-1:0]                 tag_q7;
  logic        [      Chunks-1:0][ChunkWidth-1:0] chunk_sum0_q7;
  logic        [      Chunks-1:0][ChunkWidth-1:0] chunk_sum1_q7;
  logic        [      Chunks-1:0]                 chunk_carry0_q7;
  logic        [      Chunks-1:0]                 chunk_carry1_q7;
  logic                                           csa_out_q7;
  logic                                           sticky_q7;
  logic signed [ExpCalcWidth-1:0]                 window_exp_q7;
  logic                                           eff_sub_q7;
  logic                                           sign_p_q7;
  logic                                           sign_c_q7;
  logic                                           special_q7;
  lbg_fp32_t                                      special_value_q7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q7 <= 1'b0;
    end else begin
      valid_q7 <= valid_q6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q6) begin
      tag_q7 <= tag_q6;
      for (int k = 0; k < Chunks; k++) begin
        {chunk_carry0_q7[k], chunk_sum0_q7[k]} <=
            (ChunkWidth + 1)'(csa_sum_q6[k*ChunkWidth+:ChunkWidth]) +
            (ChunkWidth + 1)'(csa_carry_q6[k*ChunkWidth+:ChunkWidth]);
        {chunk_carry1_q7[k], chunk_sum1_q7[k]} <=
            (ChunkWidth + 1)'(csa_sum_q6[k*ChunkWidth+:ChunkWidth]) +
            (ChunkWidth + 1)'(csa_carry_q6[k*ChunkWidth+:ChunkWidth]) + (ChunkWidth + 1)'(1);
      end
      csa_out_q7 <= csa_out_q6;
      sticky_q7 <= sticky_q6;
      window_exp_q7 <= window_exp_q6;
      eff_sub_q7 <= eff_sub_q6;
      sign_p_q7 <= sign_p_q6;
      sign_c_q7 <= sign_c_q6;
      special_q7 <= special_q6;
      special_value_q7 <= special_value_q6;
    end
  end

  // Stage 8: resolve the chunk carries and take the magnitude
  logic [     Chunks-1:0] carry_in0_d8;
  logic [     Chunks-1:0] carry_in1_d8;
  logic [WindowWidth-1:0] total0_d8;
  logic [WindowWidth-1:0] total1_d8;
  logic                   carry_out_d8;
  logic [WindowWidth-1:0] magnitude_d8;
  logic                   sign_d8;
  logic [  NormWidth-1:0] marker_d8;

  assign carry_in0_d8[0] = 1'b0;
  assign carry_in1_d8[0] = 1'b1;

  for (genvar k = 1; k < Chunks; k++) begin : g_chunk_carry
    assign carry_in0_d8[k] = carry_in0_d8[k-1] ? chunk_carry1_q7[k-1] : chunk_carry0_q7[k-1];
    assign carry_in1_d8[k] = carry_in1_d8[k-1] ? chunk_carry1_q7[k-1] : chunk_carry0_q7[k-1];
  end

  always_comb begin
    for (int k = 0; k < Chunks; k++) begin
      total0_d8[k*ChunkWidth+:ChunkWidth] = carry_in0_d8[k] ? chunk_sum1_q7[k] : chunk_sum0_q7[k];
      total1_d8[k*ChunkWidth+:ChunkWidth] = carry_in1_d8[k] ? chunk_sum1_q7[k] : chunk_sum0_q7[k];
    end
    carry_out_d8 = csa_out_q7 ||
        (carry_in0_d8[Chunks-1] ? chunk_carry1_q7[Chunks-1] : chunk_carry0_q7[Chunks-1]);
  end

  // P + ~C carries out exactly when P > C. The +1 of the two's complement is left out when c
  // has bits below the window, because the sticky bit stands for them.
  always_comb begin
    if (!eff_sub_q7) begin
      magnitude_d8 = total0_d8;
      sign_d8 = sign_p_q7;
    end else if (carry_out_d8) begin
      magnitude_d8 = sticky_q7 ? total0_d8 : total1_d8;
      sign_d8 = sign_p_q7;
    end else begin
      magnitude_d8 = ~total0_d8;
      sign_d8 = sign_c_q7;
    end
  end

  // Marker at the subnormal boundary, so the leading-zero count stops there
  always_comb begin
    for (int j = 0; j < NormWidth; j++) begin
      marker_d8[j] = window_exp_q7 == MarkerTop - ExpCalcWidth'(j);
    end
  end

  logic                           valid_q8;
  logic        [ FmaTagWidth-1:0] tag_q8;
  logic        [ WindowWidth-1:0] magnitude_q8;
  logic        [   NormWidth-1:0] marker_q8;
  logic                           sticky_q8;
  logic signed [ExpCalcWidth-1:0] window_exp_q8;
  logic                           sign_q8;
  logic                           special_q8;
  lbg_fp32_t                      special_value_q8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q8 <= 1'b0;
    end else begin
      valid_q8 <= valid_q7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q7) begin
      tag_q8 <= tag_q7;
      magnitude_q8 <= magnitude_d8;
      marker_q8 <= marker_d8;
      sticky_q8 <= sticky_q7;
      window_exp_q8 <= window_exp_q7;
      sign_q8 <= sign_d8;
      special_q8 <= special_q7;
      special_value_q8 <= special_value_q7;
    end
  end


  assign sum_round_valid = valid_q8;
  assign sum_round_tag = tag_q8;
  assign sum_round_magnitude = magnitude_q8;
  assign sum_round_marker = marker_q8;
  assign sum_round_sticky = sticky_q8;
  assign sum_round_window_exp = window_exp_q8;
  assign sum_round_sign = sign_q8;
  assign sum_round_special = special_q8;
  assign sum_round_special_value = special_value_q8;

endmodule
