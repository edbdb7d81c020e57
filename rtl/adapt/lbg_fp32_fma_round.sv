// Back of the binary32 FMA, stages 9 to 13: leading zeros of the marked magnitude by 16-bit
// groups, normalization by whole groups and then by bits, round to nearest even, and the
// packed result with overflow and the special results.
module lbg_fp32_fma_round
  import lbg_adapt_pkg::*;
#(
    parameter int unsigned WindowWidth  = 75,
    parameter int unsigned NormWidth    = 80,
    parameter int unsigned ExpCalcWidth = 12
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            sum_round_valid,
    input  logic         [ FmaTagWidth-1:0] sum_round_tag,
    input  logic         [ WindowWidth-1:0] sum_round_magnitude,
    input  logic         [   NormWidth-1:0] sum_round_marker,
    input  logic                            sum_round_sticky,
    input  logic signed  [ExpCalcWidth-1:0] sum_round_window_exp,
    input  logic                            sum_round_sign,
    input  logic                            sum_round_special,
    input  lbg_fp32_t                       sum_round_special_value,
    output lbg_fma_rsp_t                    rsp
);

  localparam int unsigned ExpWidth = 8;
  localparam int unsigned FractionWidth = 23;
  localparam int unsigned MantWidth = FractionWidth + 1;
  localparam int unsigned FineWidth = 4;
  localparam int unsigned GroupWidth = 16;
  localparam int unsigned Groups = NormWidth / GroupWidth;
  localparam int unsigned NormPad = NormWidth - WindowWidth;
  localparam int unsigned GroupIndexWidth = 3;
  localparam int unsigned RoundBit = NormWidth - MantWidth - 1;
  localparam logic signed [ExpCalcWidth-1:0] ExpInfinite = ExpCalcWidth'((1 << ExpWidth) - 1);
  localparam logic [Fp32Width-2:0] Infinity = 31'h7F80_0000;

  // Stage 9: leading zeros of each group of the marked magnitude
  logic [NormWidth-1:0] norm_d9;
  logic [NormWidth-1:0] marked_d9;

  assign norm_d9   = {sum_round_magnitude, NormPad'(0)};
  assign marked_d9 = norm_d9 | sum_round_marker;

  logic                                          valid_q9;
  logic        [ FmaTagWidth-1:0]                tag_q9;
  logic        [   NormWidth-1:0]                norm_q9;
  logic        [      Groups-1:0][FineWidth-1:0] group_lead_q9;
  logic        [      Groups-1:0]                group_busy_q9;
  logic                                          exact_zero_q9;
  logic                                          sticky_q9;
  logic signed [ExpCalcWidth-1:0]                exp_top_q9;
  logic                                          sign_q9;
  logic                                          special_q9;
  lbg_fp32_t                                     special_value_q9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q9 <= 1'b0;
    end else begin
      valid_q9 <= sum_round_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_round_valid) begin
      tag_q9  <= sum_round_tag;
      norm_q9 <= norm_d9;
      for (int g = 0; g < Groups; g++) begin
        group_lead_q9[g] <= lead_zeros_16(marked_d9[g*GroupWidth+:GroupWidth]);
        group_busy_q9[g] <= marked_d9[g*GroupWidth+:GroupWidth] != '0;
      end
      exact_zero_q9 <= sum_round_magnitude == '0 && !sum_round_sticky;
      sticky_q9 <= sum_round_sticky;
      exp_top_q9 <= sum_round_window_exp - ExpCalcWidth'(1);
      sign_q9 <= sum_round_sign;
      special_q9 <= sum_round_special;
      special_value_q9 <= sum_round_special_value;
    end
  end

  // Stage 10: first busy group and the shift by whole groups
  logic [GroupIndexWidth-1:0] group_skip_d10;
  logic [      FineWidth-1:0] fine_d10;

  always_comb begin
    group_skip_d10 = GroupIndexWidth'(Groups - 1);
    fine_d10 = group_lead_q9[0];
    for (int g = 0; g < Groups - 1; g++) begin
      if (group_busy_q9[g+1]) begin
        group_skip_d10 = GroupIndexWidth'(Groups - 2 - g);
        fine_d10 = group_lead_q9[g+1];
      end
    end
  end

  logic                              valid_q10;
  logic        [    FmaTagWidth-1:0] tag_q10;
  logic        [      NormWidth-1:0] norm_q10;
  logic        [GroupIndexWidth-1:0] group_skip_q10;
  logic        [      FineWidth-1:0] fine_q10;
  logic                              exact_zero_q10;
  logic                              sticky_q10;
  logic signed [   ExpCalcWidth-1:0] exp_top_q10;
  logic                              sign_q10;
  logic                              special_q10;
  lbg_fp32_t                         special_value_q10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q10 <= 1'b0;
    end else begin
      valid_q10 <= valid_q9;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q9) begin
      tag_q10 <= tag_q9;
      norm_q10 <= norm_q9 << {group_skip_d10, FineWidth'(0)};
      group_skip_q10 <= group_skip_d10;
      fine_q10 <= fine_d10;
      exact_zero_q10 <= exact_zero_q9;
      sticky_q10 <= sticky_q9;
      exp_top_q10 <= exp_top_q9;
      sign_q10 <= sign_q9;
      special_q10 <= special_q9;
      special_value_q10 <= special_value_q9;
    end
  end

  // Stage 11: fine shift, round and sticky bits, round to nearest even
  logic [NormWidth-1:0] norm_d11;
  logic                 round_d11;
  logic                 below_d11;

  assign norm_d11  = norm_q10 << fine_q10;
  assign round_d11 = norm_d11[RoundBit];
  assign below_d11 = norm_d11[RoundBit-1:0] != '0 || sticky_q10;

  logic                           valid_q11;
  logic        [ FmaTagWidth-1:0] tag_q11;
  logic        [   MantWidth-1:0] mant_q11;
  logic                           round_up_q11;
  logic signed [ExpCalcWidth-1:0] exp_base_q11;
  logic                           exact_zero_q11;
  logic                           sign_q11;
  logic                           special_q11;
  lbg_fp32_t                      special_value_q11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q11 <= 1'b0;
    end else begin
      valid_q11 <= valid_q10;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q10) begin
      tag_q11 <= tag_q10;
      mant_q11 <= norm_d11[NormWidth-1-:MantWidth];
      round_up_q11 <= round_d11 && (below_d11 || norm_d11[RoundBit+1]);
      exp_base_q11 <= exp_top_q10 - ExpCalcWidth'({group_skip_q10, fine_q10});
      exact_zero_q11 <= exact_zero_q10;
      sign_q11 <= sign_q10;
      special_q11 <= special_q10;
      special_value_q11 <= special_value_q10;
    end
  end

  // Stage 12: fraction increment
  logic                            valid_q12;
  logic        [  FmaTagWidth-1:0] tag_q12;
  logic        [FractionWidth-1:0] frac_q12;
  logic                            frac_carry_q12;
  logic                            hidden_q12;
  logic signed [ ExpCalcWidth-1:0] exp_base_q12;
  logic                            exact_zero_q12;
  logic                            sign_q12;
  logic                            special_q12;
  lbg_fp32_t                       special_value_q12;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q12 <= 1'b0;
    end else begin
      valid_q12 <= valid_q11;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q11) begin
      tag_q12 <= tag_q11;
      {frac_carry_q12, frac_q12} <= MantWidth'(mant_q11[FractionWidth-1:0]) + MantWidth'(round_up_q11);
      hidden_q12 <= mant_q11[FractionWidth];
      exp_base_q12 <= exp_base_q11;
      exact_zero_q12 <= exact_zero_q11;
      sign_q12 <= sign_q11;
      special_q12 <= special_q11;
      special_value_q12 <= special_value_q11;
    end
  end

  // Stage 13: exponent, overflow and the response
  logic signed [ExpCalcWidth-1:0] exp_field_d13;
  lbg_fp32_t                      result_d13;

  // The hidden bit and the fraction carry land in the exponent field
  assign exp_field_d13 = exp_base_q12 + ExpCalcWidth'(hidden_q12) + ExpCalcWidth'(frac_carry_q12);

  always_comb begin
    if (special_q12) begin
      result_d13 = special_value_q12;
    end else if (exact_zero_q12) begin
      result_d13 = '0;
    end else if (exp_field_d13 >= ExpInfinite) begin
      result_d13 = {sign_q12, Infinity};
    end else begin
      result_d13 = {sign_q12, exp_field_d13[ExpWidth-1:0], frac_q12};
    end
  end

  logic                        valid_q13;
  logic      [FmaTagWidth-1:0] tag_q13;
  lbg_fp32_t                   result_q13;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q13 <= 1'b0;
    end else begin
      valid_q13 <= valid_q12;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q12) begin
      tag_q13    <= tag_q12;
      result_q13 <= result_d13;
    end
  end

  assign rsp.valid  = valid_q13;
  assign rsp.tag    = tag_q13;
  assign rsp.result = result_q13;

endmodule
