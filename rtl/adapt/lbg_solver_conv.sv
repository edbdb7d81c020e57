// Exact split of a 48-bit accumulator component into binary32 high and low parts
//
// The high part is the value rounded to 24 significant bits, ties to even, and the low part is
// the remainder, which never needs more than 24 bits. The magnitude is formed in two 24-bit
// halves with a registered carry, normalized by its leading-zero count and rounded, and the
// remainder is then normalized on its own. The pipeline has no valid bit and no reset.
module lbg_solver_conv
  import lbg_adapt_pkg::*;
  import lbg_solver_pkg::*;
(
    input  logic                         clk,
    input  logic signed [AccumWidth-1:0] in_value,
    output lbg_fp32_t                    out_high,
    output lbg_fp32_t                    out_low
);

  localparam int unsigned HalfWidth = AccumWidth / 2;
  localparam int unsigned MantWidth = 24;
  localparam int unsigned LeadWidth = $clog2(AccumWidth + 1);
  localparam int unsigned LowLeadWidth = $clog2(MantWidth + 1);
  localparam int unsigned GroupWidth = 8;
  localparam int unsigned Groups = AccumWidth / GroupWidth;
  localparam int unsigned LowGroups = MantWidth / GroupWidth;
  localparam int unsigned ExpWidth = 8;
  localparam int unsigned StoredFracWidth = 23;
  localparam logic [ExpWidth-1:0] HighExpBase = ExpWidth'(127 + AccumWidth - 1);
  localparam logic [ExpWidth-1:0] LowExpBase = ExpWidth'(127 + MantWidth - 1);
  localparam int unsigned Stages = 8;

  if (Stages != ConvLatency) begin : g_latency_check
    $error("lbg_solver_conv pipeline depth differs from ConvLatency");
  end

  // Leading zeros of one byte, eight when it is empty
  function automatic logic [3:0] byte_lead(input logic [GroupWidth-1:0] value);
    byte_lead = 4'd8;
    for (int b = 0; b < GroupWidth; b++) begin
      if (value[b]) begin
        byte_lead = 4'(GroupWidth - 1 - b);
      end
    end
  endfunction

  // Leading zeros of the 48-bit magnitude, 48 when it is zero
  function automatic logic [LeadWidth-1:0] lead_zeros(input logic [AccumWidth-1:0] value);
    lead_zeros = LeadWidth'(AccumWidth);
    for (int g = 0; g < Groups; g++) begin
      if (value[g*GroupWidth+:GroupWidth] != '0) begin
        lead_zeros = LeadWidth'((Groups - 1 - g) * GroupWidth) +
            LeadWidth'(byte_lead(value[g*GroupWidth+:GroupWidth]));
      end
    end
  endfunction

  // Leading zeros of the 24-bit remainder, 24 when it is zero
  function automatic logic [LowLeadWidth-1:0] low_lead_zeros(input logic [MantWidth-1:0] value);
    low_lead_zeros = LowLeadWidth'(MantWidth);
    for (int g = 0; g < LowGroups; g++) begin
      if (value[g*GroupWidth+:GroupWidth] != '0) begin
        low_lead_zeros = LowLeadWidth'((LowGroups - 1 - g) * GroupWidth) +
            LowLeadWidth'(byte_lead(value[g*GroupWidth+:GroupWidth]));
      end
    end
  endfunction

  // Input register
  logic [AccumWidth-1:0] value_q1;

  always_ff @(posedge clk) begin
    value_q1 <= in_value;
  end

  // Magnitude, low half and its carry
  logic                 sign_q2;
  logic [HalfWidth-1:0] upper_q2;
  logic [HalfWidth-1:0] lower_q2;
  logic                 carry_q2;
  logic [  HalfWidth:0] lower_sum_d1;

  assign lower_sum_d1 = value_q1[AccumWidth-1] ? {1'b0, ~value_q1[HalfWidth-1:0]} + 1'b1
                                               : {1'b0, value_q1[HalfWidth-1:0]};

  always_ff @(posedge clk) begin
    sign_q2  <= value_q1[AccumWidth-1];
    upper_q2 <= value_q1[AccumWidth-1-:HalfWidth];
    lower_q2 <= lower_sum_d1[HalfWidth-1:0];
    carry_q2 <= lower_sum_d1[HalfWidth];
  end

  // Magnitude, high half
  logic                  sign_q3;
  logic [AccumWidth-1:0] magnitude_q3;

  always_ff @(posedge clk) begin
    sign_q3 <= sign_q2;
    magnitude_q3 <= {sign_q2 ? ~upper_q2 + HalfWidth'(carry_q2) : upper_q2, lower_q2};
  end

  // Leading zeros
  logic                  sign_q4;
  logic [AccumWidth-1:0] magnitude_q4;
  logic [ LeadWidth-1:0] lead_q4;

  always_ff @(posedge clk) begin
    sign_q4      <= sign_q3;
    magnitude_q4 <= magnitude_q3;
    lead_q4      <= lead_zeros(magnitude_q3);
  end

  // Normalization, the leading one goes to bit 47
  logic                  sign_q5;
  logic [AccumWidth-1:0] norm_q5;
  logic [ LeadWidth-1:0] lead_q5;
  logic                  zero_q5;

  always_ff @(posedge clk) begin
    sign_q5 <= sign_q4;
    norm_q5 <= magnitude_q4 << lead_q4;
    lead_q5 <= lead_q4;
    zero_q5 <= (lead_q4 == LeadWidth'(AccumWidth));
  end

  // Rounding to 24 bits. Rounding up leaves the negative remainder 2^24 - dropped bits.
  logic                 round_up_d5;
  logic [  MantWidth:0] high_mant_d5;
  logic [MantWidth-1:0] low_mant_d5;
  logic                 sign_q6;
  logic [  MantWidth:0] high_mant_q6;
  logic [MantWidth-1:0] low_mant_q6;
  logic                 low_sign_q6;
  logic [LeadWidth-1:0] lead_q6;
  logic                 zero_q6;

  assign round_up_d5 = norm_q5[MantWidth-1] &&
      ((norm_q5[MantWidth-2:0] != '0) || norm_q5[MantWidth]);
  assign high_mant_d5 = {1'b0, norm_q5[AccumWidth-1-:MantWidth]} + (MantWidth + 1)'(round_up_d5);
  assign low_mant_d5 = round_up_d5 ? MantWidth'((1 << MantWidth) - norm_q5[MantWidth-1:0])
                                   : norm_q5[MantWidth-1:0];

  always_ff @(posedge clk) begin
    sign_q6      <= sign_q5;
    high_mant_q6 <= high_mant_d5;
    low_mant_q6  <= low_mant_d5;
    low_sign_q6  <= sign_q5 ^ round_up_d5;
    lead_q6      <= lead_q5;
    zero_q6      <= zero_q5;
  end

  // High part packed, leading zeros of the remainder
  lbg_fp32_t                    high_d6;
  logic      [    ExpWidth-1:0] high_exp_d6;
  lbg_fp32_t                    high_q7;
  logic      [   MantWidth-1:0] low_mant_q7;
  logic                         low_sign_q7;
  logic      [   LeadWidth-1:0] lead_q7;
  logic      [LowLeadWidth-1:0] low_lead_q7;

  assign high_exp_d6 = HighExpBase - ExpWidth'(lead_q6) + ExpWidth'(high_mant_q6[MantWidth]);

  always_comb begin
    if (zero_q6) begin
      high_d6 = Fp32PlusZero;
    end else if (high_mant_q6[MantWidth]) begin
      high_d6 = {sign_q6, high_exp_d6, StoredFracWidth'(0)};
    end else begin
      high_d6 = {sign_q6, high_exp_d6, high_mant_q6[StoredFracWidth-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    high_q7     <= high_d6;
    low_mant_q7 <= low_mant_q6;
    low_sign_q7 <= low_sign_q6;
    lead_q7     <= lead_q6;
    low_lead_q7 <= low_lead_zeros(low_mant_q6);
  end

  // Low part packed, bit 0 of the remainder weighs 2^-lead
  logic      [StoredFracWidth-1:0] low_frac_d7;
  logic      [       ExpWidth-1:0] low_exp_d7;
  lbg_fp32_t                       low_d7;
  lbg_fp32_t                       high_q8;
  lbg_fp32_t                       low_q8;

  assign low_frac_d7 = StoredFracWidth'(low_mant_q7 << low_lead_q7);
  assign low_exp_d7 = LowExpBase - ExpWidth'(low_lead_q7) - ExpWidth'(lead_q7);
  assign low_d7 = (low_mant_q7 == '0) ? Fp32PlusZero : {low_sign_q7, low_exp_d7, low_frac_d7};

  always_ff @(posedge clk) begin
    high_q8 <= high_q7;
    low_q8  <= low_d7;
  end

  assign out_high = high_q8;
  assign out_low  = low_q8;

endmodule
