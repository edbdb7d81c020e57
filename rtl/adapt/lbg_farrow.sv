// Cubic Farrow fractional delay with a delay that is fixed for a whole pass
//
// Because the delay does not change within a pass, we look up the four tap weights of the
// requested phase from the generated table instead of evaluating the polynomials per sample.
// The window shifts on valid samples only. Products are split two bits above the 16-bit
// rounding point and the halves are summed in separate trees, which gives the 16-bit sample or,
// in fine mode, the same delay with two more fraction bits from one tree.
module lbg_farrow
  import lbg_pkg::*;
  import lbg_farrow_coeffs_pkg::*;
#(
    localparam int unsigned FracWidth = $clog2(FarrowPhases),
    localparam int unsigned FineBits  = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                    align_farrow_clear,
    input logic    [FracWidth-1:0] align_farrow_frac,
    input logic                    align_farrow_fine,
    input logic                    align_farrow_valid,
    input lbg_iq_t                 align_farrow_sample,

    output logic                                   farrow_align_valid,
    output logic signed [SampleWidth+FineBits-1:0] farrow_align_i,
    output logic signed [SampleWidth+FineBits-1:0] farrow_align_q
);

  localparam int unsigned SplitShift = FarrowCoeffFrac - FineBits;
  localparam int unsigned FineWidth = SampleWidth + FineBits;
  localparam int unsigned ProductWidth = SampleWidth + FarrowCoeffWidth;
  localparam int unsigned HighWidth = ProductWidth - SplitShift;
  localparam int unsigned PairHighWidth = HighWidth + 1;
  localparam int unsigned SumHighWidth = HighWidth + 2;
  localparam int unsigned PairLowWidth = SplitShift + 2;
  localparam int unsigned SumLowWidth = SplitShift + 3;
  localparam int unsigned CarryWidth = SumLowWidth - SplitShift;
  localparam logic [PairLowWidth-1:0] FineHalf = PairLowWidth'(1) << (SplitShift - 1);
  localparam logic [SumHighWidth-1:0] CoarseHalf = SumHighWidth'(1) << (FineBits - 1);
  localparam logic signed [SumHighWidth-1:0] FineMax = SumHighWidth'((1 << (FineWidth - 1)) - 1);
  localparam logic signed [SumHighWidth-1:0] FineMin = -SumHighWidth'(1 << (FineWidth - 1));
  localparam logic signed [SumHighWidth-1:0] SampleMax = SumHighWidth'((1 << (SampleWidth - 1)) - 1);
  localparam logic signed [SumHighWidth-1:0] SampleMin = -SumHighWidth'(1 << (SampleWidth - 1));

  typedef logic signed [FarrowCoeffWidth-1:0] tap_t;

  // Split product of one tap and component
  typedef struct packed {
    logic signed [HighWidth-1:0] high;
    logic [SplitShift-1:0]       low;
  } split_t;

  // Partial sums of one component
  typedef struct packed {
    logic signed [PairHighWidth-1:0] high_01;
    logic signed [PairHighWidth-1:0] high_23;
    logic [PairLowWidth-1:0]         low_01;
    logic [PairLowWidth-1:0]         low_23;
  } pair_t;

  typedef struct packed {
    logic signed [SumHighWidth-1:0] high;
    logic [CarryWidth-1:0]          carry;
  } total_t;

  // The phase table must follow from the polynomials and the phase gains by one rounding
  localparam int unsigned PhaseShift = (FarrowOrders - 1) * FracWidth;
  localparam int unsigned TapShift = PhaseShift + FarrowGainFrac;

  function automatic bit phase_taps_match();
    longint total;
    longint power;
    phase_taps_match = 1'b1;
    for (int phase = 0; phase < FarrowPhases; phase++) begin
      for (int t = 0; t < FarrowTaps; t++) begin
        total = 0;
        power = longint'(1) << PhaseShift;
        for (int p = 0; p < FarrowOrders; p++) begin
          total = total + longint'($signed(FarrowPoly[p][t])) * power;
          power = (power * phase) >>> FracWidth;
        end
        total = total * longint'(FarrowPhaseGain[phase]);
        total = (total + (longint'(1) <<< (TapShift - 1))) >>> TapShift;
        if (tap_t'(total) != tap_t'(FarrowPhaseTaps[phase][t])) begin
          phase_taps_match = 1'b0;
        end
      end
    end
  endfunction

  if (!phase_taps_match()) begin : g_table_check
    $error("lbg_farrow: phase taps do not follow from the polynomials and phase gains");
  end

  tap_t        [FarrowTaps-1:0] taps_q;
  lbg_iq_t     [FarrowTaps-1:0] window_s1;
  split_t      [FarrowTaps-1:0] product_i_s2;
  split_t      [FarrowTaps-1:0] product_q_s2;
  pair_t                        pair_i_s3;
  pair_t                        pair_q_s3;
  total_t                       total_i_s4;
  total_t                       total_q_s4;
  logic signed [ FineWidth-1:0] sample_i_s5;
  logic signed [ FineWidth-1:0] sample_q_s5;
  logic                         valid_s1;
  logic                         valid_s2;
  logic                         valid_s3;
  logic                         valid_s4;
  logic                         valid_s5;

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else if (align_farrow_clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s1 <= align_farrow_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  // Phase taps, window with the newest sample in entry 0
  always_ff @(posedge clk) begin
    for (int t = 0; t < FarrowTaps; t++) begin
      taps_q[t] <= FarrowPhaseTaps[align_farrow_frac][t];
    end
    if (align_farrow_valid) begin
      window_s1[0] <= align_farrow_sample;
      for (int k = 1; k < FarrowTaps; k++) begin
        window_s1[k] <= window_s1[k-1];
      end
    end
  end

  // Products, tap t weighs the sample FarrowTaps-1-t beats old
  function automatic split_t split_product(input tap_t tap,
                                           input logic signed [SampleWidth-1:0] sample);
    logic signed [ProductWidth-1:0] product;
    product = tap * sample;
    return '{high: product[ProductWidth-1:SplitShift], low: product[SplitShift-1:0]};
  endfunction

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int t = 0; t < FarrowTaps; t++) begin
        product_i_s2[t] <= split_product(taps_q[t], window_s1[FarrowTaps-1-t].i);
        product_q_s2[t] <= split_product(taps_q[t], window_s1[FarrowTaps-1-t].q);
      end
    end
  end

  // Adder tree, first level; the fine rounding half is one more leaf of the low tree
  function automatic pair_t pair_sums(input split_t [FarrowTaps-1:0] product, input logic fine);
    pair_t sums;
    sums.high_01 = PairHighWidth'(product[0].high) + PairHighWidth'(product[1].high);
    sums.high_23 = PairHighWidth'(product[2].high) + PairHighWidth'(product[3].high);
    sums.low_01 = PairLowWidth'(product[0].low) + PairLowWidth'(product[1].low);
    sums.low_23  = PairLowWidth'(product[2].low) + PairLowWidth'(product[3].low) +
        (fine ? FineHalf : '0);
    return sums;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      pair_i_s3 <= pair_sums(product_i_s2, align_farrow_fine);
      pair_q_s3 <= pair_sums(product_q_s2, align_farrow_fine);
    end
  end

  // Adder tree, second level, with the coarse rounding half as one more leaf
  function automatic total_t total_sums(input pair_t pair, input logic fine);
    total_t total;
    total.high = SumHighWidth'(pair.high_01) + SumHighWidth'(pair.high_23) +
        (fine ? '0 : CoarseHalf);
    total.carry = CarryWidth'((SumLowWidth'(pair.low_01) + SumLowWidth'(pair.low_23)) >> SplitShift);
    return total;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      total_i_s4 <= total_sums(pair_i_s3, align_farrow_fine);
      total_q_s4 <= total_sums(pair_q_s3, align_farrow_fine);
    end
  end

  // Rounding carry and saturation. The 16-bit result is floor(sum / 4) of the sum with the
  // coarse half, which equals rounding the exact sum at bit 16 because the low tree carries no
  // half in that mode.
  function automatic logic signed [FineWidth-1:0] round_saturate(input total_t total,
                                                                 input logic fine);
    logic signed [SumHighWidth-1:0] sum;
    logic signed [SumHighWidth-1:0] coarse;
    sum = total.high + SumHighWidth'(total.carry);
    if (fine) begin
      if (sum > FineMax) begin
        return FineMax[FineWidth-1:0];
      end else if (sum < FineMin) begin
        return FineMin[FineWidth-1:0];
      end
      return sum[FineWidth-1:0];
    end
    coarse = sum >>> FineBits;
    if (coarse > SampleMax) begin
      return SampleMax[FineWidth-1:0];
    end else if (coarse < SampleMin) begin
      return SampleMin[FineWidth-1:0];
    end
    return coarse[FineWidth-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      sample_i_s5 <= round_saturate(total_i_s4, align_farrow_fine);
      sample_q_s5 <= round_saturate(total_q_s4, align_farrow_fine);
    end
  end

  assign farrow_align_valid = valid_s5;
  assign farrow_align_i = sample_i_s5;
  assign farrow_align_q = sample_q_s5;

endmodule
