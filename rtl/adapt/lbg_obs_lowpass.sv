// Error low-pass of the observation model
//
// A zero-phase FIR of LowpassTaps constant taps on the raw error ml - x, with x carried beside
// it to the filter centre, so the output of each beat is the filtered error of the sample
// LowpassHalf beats earlier together with that sample's x. The window and the x line move only
// on valid beats. We add the symmetric pairs first and split every product into its low
// LowpassCoeffFrac bits and the rest, so the rounding is exact and both adder trees stay narrow.
module lbg_obs_lowpass
  import lbg_pkg::*;
  import lbg_error_lowpass_pkg::*;
#(
    parameter  int unsigned TagWidth = 1,
    // Clocks from a valid input to its output
    localparam int unsigned Latency  = $clog2(LowpassHalf + 2) + 3
) (
    input logic clk,
    input logic rst_n,

    input logic                   model_lowpass_valid,
    input lbg_iq_t                model_lowpass_error,
    input lbg_iq_t                model_lowpass_x,
    input logic    [TagWidth-1:0] model_lowpass_tag,

    output logic                   lowpass_model_valid,
    output lbg_iq_t                lowpass_model_error,
    output lbg_iq_t                lowpass_model_x,
    output logic    [TagWidth-1:0] lowpass_model_tag
);

  localparam int unsigned Components = 2;
  localparam int unsigned Span = LowpassTaps - 1;
  localparam int unsigned Pairs = LowpassHalf + 1;
  // The rounding constant 2^(LowpassCoeffFrac-1) is one more leaf of the low tree
  localparam int unsigned TreeLevels = $clog2(Pairs + 1);
  localparam int unsigned Leaves = 1 << TreeLevels;
  localparam int unsigned PairWidth = SampleWidth + 1;
  localparam int unsigned ProductWidth = PairWidth + LowpassCoeffWidth;
  localparam int unsigned LowWidth = LowpassCoeffFrac;
  localparam int unsigned HighWidth = ProductWidth - LowpassCoeffFrac;
  localparam int unsigned LowSumWidth = LowWidth + TreeLevels;
  localparam int unsigned HighSumWidth = HighWidth + TreeLevels;
  localparam int unsigned CarryWidth = LowSumWidth - LowWidth;
  localparam int unsigned OutSumWidth = HighSumWidth + 1;
  localparam logic [LowWidth-1:0] LowRound = LowWidth'(1) << (LowWidth - 1);

  localparam int unsigned StageWindow = 1;
  localparam int unsigned StageProduct = 2;
  localparam int unsigned StageRoot = StageProduct + TreeLevels;

  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  function automatic sample_t component(input lbg_iq_t value, input int unsigned c);
    return (c == 0) ? value.i : value.q;
  endfunction

  function automatic sample_t sat_sample(input logic signed [OutSumWidth-1:0] value);
    if (value > OutSumWidth'(32767)) return 16'sh7FFF;
    if (value < -OutSumWidth'(32768)) return 16'sh8000;
    return value[SampleWidth-1:0];
  endfunction

  // Beat valid and tag, one stage a clock
  logic [Latency:1] valid_q;
  logic [TagWidth-1:0] tag_q[1:Latency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], model_lowpass_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (model_lowpass_valid) begin
      tag_q[1] <= model_lowpass_tag;
    end
    for (int s = 2; s <= Latency; s++) begin
      if (valid_q[s-1]) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  // Stage 1: the window moves with every valid beat and the pre-adds see the new window, whose
  // entry 0 is the beat itself and entry LowpassHalf the centre
  lbg_iq_t window_q[Span];
  lbg_iq_t x_line_q[LowpassHalf];
  lbg_iq_t span[LowpassTaps];
  pair_t pair_s1_q[Components][Pairs];

  always_comb begin
    span[0] = model_lowpass_error;
    for (int j = 1; j < LowpassTaps; j++) begin
      span[j] = window_q[j-1];
    end
  end

  always_ff @(posedge clk) begin
    if (model_lowpass_valid) begin
      window_q[0] <= model_lowpass_error;
      for (int j = 1; j < Span; j++) begin
        window_q[j] <= window_q[j-1];
      end
      x_line_q[0] <= model_lowpass_x;
      for (int j = 1; j < LowpassHalf; j++) begin
        x_line_q[j] <= x_line_q[j-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (model_lowpass_valid) begin
      for (int c = 0; c < Components; c++) begin
        pair_s1_q[c][0] <= PairWidth'(component(span[LowpassHalf], c));
        for (int k = 1; k < Pairs; k++) begin
          pair_s1_q[c][k] <= PairWidth'(component(span[LowpassHalf-k], c)) +
              PairWidth'(component(span[LowpassHalf+k], c));
        end
      end
    end
  end

  // x of the centre sample waits for the filter output
  lbg_iq_t x_q[StageWindow:Latency];

  always_ff @(posedge clk) begin
    if (model_lowpass_valid) begin
      x_q[StageWindow] <= x_line_q[LowpassHalf-1];
    end
    for (int s = StageWindow + 1; s <= Latency; s++) begin
      if (valid_q[s-1]) begin
        x_q[s] <= x_q[s-1];
      end
    end
  end

  // Stage 2: products by the constant coefficients
  product_t product_s2_q[Components][Pairs];

  always_ff @(posedge clk) begin
    if (valid_q[StageWindow]) begin
      for (int c = 0; c < Components; c++) begin
        for (int k = 0; k < Pairs; k++) begin
          product_s2_q[c][k] <= ProductWidth'(pair_s1_q[c][k]) *
              ProductWidth'($signed(LowpassCoeffs[k]));
        end
      end
    end
  end

  // Tree leaves: the low and high part of every product, the rounding constant, then zeros
  logic [LowWidth-1:0] leaf_low_s2[Components][Leaves];
  logic signed [HighWidth-1:0] leaf_high_s2[Components][Leaves];

  always_comb begin
    for (int c = 0; c < Components; c++) begin
      for (int k = 0; k < Pairs; k++) begin
        leaf_low_s2[c][k]  = product_s2_q[c][k][LowWidth-1:0];
        leaf_high_s2[c][k] = product_s2_q[c][k][ProductWidth-1:LowWidth];
      end
      leaf_low_s2[c][Pairs]  = LowRound;
      leaf_high_s2[c][Pairs] = '0;
      for (int k = Pairs + 1; k < Leaves; k++) begin
        leaf_low_s2[c][k]  = '0;
        leaf_high_s2[c][k] = '0;
      end
    end
  end

  // Stages 3 on: one adder level a stage in each tree
  for (genvar level = 1; level <= TreeLevels; level++) begin : g_tree
    localparam int unsigned Count = Leaves >> level;
    localparam int unsigned LowLevelWidth = LowWidth + level;
    localparam int unsigned HighLevelWidth = HighWidth + level;

    logic [LowLevelWidth-1:0] low_q[Components][Count];
    logic signed [HighLevelWidth-1:0] high_q[Components][Count];

    if (level == 1) begin : g_leaves
      always_ff @(posedge clk) begin
        if (valid_q[StageProduct]) begin
          for (int c = 0; c < Components; c++) begin
            for (int k = 0; k < Count; k++) begin
              low_q[c][k] <= LowLevelWidth'(leaf_low_s2[c][2*k]) + LowLevelWidth'(leaf_low_s2[c][2*k+1]);
              high_q[c][k] <= HighLevelWidth'(leaf_high_s2[c][2*k]) +
                  HighLevelWidth'(leaf_high_s2[c][2*k+1]);
            end
          end
        end
      end
    end else begin : g_adders
      always_ff @(posedge clk) begin
        if (valid_q[StageProduct+level-1]) begin
          for (int c = 0; c < Components; c++) begin
            for (int k = 0; k < Count; k++) begin
              low_q[c][k] <= LowLevelWidth'(g_tree[level-1].low_q[c][2*k]) +
                  LowLevelWidth'(g_tree[level-1].low_q[c][2*k+1]);
              high_q[c][k] <= HighLevelWidth'(g_tree[level-1].high_q[c][2*k]) +
                  HighLevelWidth'(g_tree[level-1].high_q[c][2*k+1]);
            end
          end
        end
      end
    end
  end

  // Last stage: the carry_s7 of the low sum into the high sum, then saturation
  logic [CarryWidth-1:0] carry_s7[Components];
  logic [LowWidth-1:0] unused_low_s7[Components];
  logic signed [OutSumWidth-1:0] out_sum_s7[Components];
  lbg_iq_t error_s8_q;

  always_comb begin
    for (int c = 0; c < Components; c++) begin
      {carry_s7[c], unused_low_s7[c]} = g_tree[TreeLevels].low_q[c][0];
      out_sum_s7[c] = OutSumWidth'(g_tree[TreeLevels].high_q[c][0]) +
          OutSumWidth'($signed({1'b0, carry_s7[c]}));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[StageRoot]) begin
      error_s8_q.i <= sat_sample(out_sum_s7[0]);
      error_s8_q.q <= sat_sample(out_sum_s7[1]);
    end
  end

  assign lowpass_model_valid = valid_q[Latency];
  assign lowpass_model_error = error_s8_q;
  assign lowpass_model_x = x_q[Latency];
  assign lowpass_model_tag = tag_q[Latency];

  logic unused_bits;
  assign unused_bits = ^{unused_low_s7[0], unused_low_s7[1]};

endmodule
