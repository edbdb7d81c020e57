// Cubic Farrow fractional delay with a delay that is fixed for a whole pass
//
// Because the delay does not change within a pass, we look up the tap weights of the requested
// phase from the generated table instead of evaluating the polynomials per sample. The window
// shifts on valid samples only. Products are split two bits above the 16-bit rounding point and
// the halves are summed in separate trees, so the final add gives the sample with two more
// fraction bits (fine mode), and the 16-bit sample is that sum rounded at bit 1.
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
  localparam int unsigned TreeLevels = $clog2(FarrowTaps);
  localparam int unsigned TreeLeaves = 1 << TreeLevels;
  localparam int unsigned TreeNodes = TreeLeaves / 2;
  localparam int unsigned TreeHighWidth = HighWidth + TreeLevels;
  localparam int unsigned TreeLowWidth = SplitShift + TreeLevels;
  localparam int unsigned CarryWidth = TreeLowWidth - SplitShift;
  localparam int unsigned SumWidth = TreeHighWidth + 1;

  // Stages: taps and window, products, the tree levels, the final add, rounding
  localparam int unsigned Latency = TreeLevels + 4;
  localparam int unsigned ProductStage = 2;
  localparam int unsigned AddStage = ProductStage + TreeLevels;

  // Clamp limits on the final sum V. The 16-bit result is floor((V + 2) / 4), so it leaves its
  // range from V = 131070 up and from V = -131075 down.
  localparam logic signed [SumWidth-1:0] FineMax = SumWidth'((1 << (FineWidth - 1)) - 1);
  localparam logic signed [SumWidth-1:0] FineMin = -SumWidth'(1 << (FineWidth - 1));
  localparam logic signed [SumWidth-1:0] CoarseOver = SumWidth'((1 << (FineWidth - 1)) - 2);
  localparam logic signed [SumWidth-1:0] CoarseUnder = -SumWidth'((1 << (FineWidth - 1)) + 2);
  localparam logic signed [FineWidth-1:0] SampleMax = FineWidth'((1 << (SampleWidth - 1)) - 1);
  localparam logic signed [FineWidth-1:0] SampleMin = -FineWidth'(1 << (SampleWidth - 1));

  typedef logic signed [FarrowCoeffWidth-1:0] tap_t;

  // Split product of one tap and component
  typedef struct packed {
    logic signed [HighWidth-1:0] high;
    logic [SplitShift-1:0]       low;
  } split_t;

  // Partial sums of both halves at one tree node
  typedef struct packed {
    logic signed [TreeHighWidth-1:0] high;
    logic [TreeLowWidth-1:0]         low;
  } part_t;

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

  tap_t        [FarrowTaps-1:0]                taps_q;
  lbg_iq_t     [FarrowTaps-1:0]                window_s1;
  split_t      [FarrowTaps-1:0]                product_i_s2;
  split_t      [FarrowTaps-1:0]                product_q_s2;
  part_t       [TreeLeaves-1:0]                leaf_i;
  part_t       [TreeLeaves-1:0]                leaf_q;
  part_t       [TreeLevels-1:0][TreeNodes-1:0] tree_i_q;
  part_t       [TreeLevels-1:0][TreeNodes-1:0] tree_q_q;
  logic signed [  SumWidth-1:0]                sum_i_q;
  logic signed [  SumWidth-1:0]                sum_q_q;
  logic signed [ FineWidth-1:0]                sample_i_q;
  logic signed [ FineWidth-1:0]                sample_q_q;
  logic        [     Latency:1]                valid_q;

  // Valid pipeline, entry k for stage k
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (align_farrow_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], align_farrow_valid};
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
    if (valid_q[1]) begin
      for (int t = 0; t < FarrowTaps; t++) begin
        product_i_s2[t] <= split_product(taps_q[t], window_s1[FarrowTaps-1-t].i);
        product_q_s2[t] <= split_product(taps_q[t], window_s1[FarrowTaps-1-t].q);
      end
    end
  end

  // Tree leaves, padded with zeros to a power of two
  function automatic part_t leaf(input split_t product);
    return '{high: TreeHighWidth'(product.high), low: TreeLowWidth'(product.low)};
  endfunction

  always_comb begin
    leaf_i = '0;
    leaf_q = '0;
    for (int t = 0; t < FarrowTaps; t++) begin
      leaf_i[t] = leaf(product_i_s2[t]);
      leaf_q[t] = leaf(product_q_s2[t]);
    end
  end

  // Adder tree, one level a stage
  function automatic part_t add_parts(input part_t first, input part_t second);
    return '{high: first.high + second.high, low: first.low + second.low};
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[ProductStage]) begin
      for (int node = 0; node < TreeNodes; node++) begin
        tree_i_q[0][node] <= add_parts(leaf_i[2*node], leaf_i[2*node+1]);
        tree_q_q[0][node] <= add_parts(leaf_q[2*node], leaf_q[2*node+1]);
      end
    end
    for (int level = 1; level < TreeLevels; level++) begin
      if (valid_q[ProductStage+level]) begin
        for (int node = 0; node < TreeNodes; node++) begin
          if (node < (TreeLeaves >> (level + 1))) begin
            tree_i_q[level][node] <= add_parts(
                tree_i_q[level-1][2*node], tree_i_q[level-1][2*node+1]
            );
            tree_q_q[level][node] <= add_parts(
                tree_q_q[level-1][2*node], tree_q_q[level-1][2*node+1]
            );
          end else begin
            tree_i_q[level][node] <= '0;
            tree_q_q[level][node] <= '0;
          end
        end
      end
    end
  end

  // Final add V = H + floor(L / 2^14), with bit 13 of L as carry-in in fine mode. The carry
  // enters through a bit below the operands, so the stage stays one two-operand adder.
  function automatic logic signed [SumWidth-1:0] final_sum(input part_t total, input logic fine);
    logic [CarryWidth-1:0] carry;
    carry = total.low[TreeLowWidth-1:SplitShift];
    return SumWidth'(({SumWidth'(total.high), 1'b1} +
                      {SumWidth'(carry), fine & total.low[SplitShift-1]}) >> 1);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[AddStage]) begin
      sum_i_q <= final_sum(tree_i_q[TreeLevels-1][0], align_farrow_fine);
      sum_q_q <= final_sum(tree_q_q[TreeLevels-1][0], align_farrow_fine);
    end
  end

  // Rounding and clamp. The 16-bit result floor((V + 2) / 4) is floor(V / 4) plus bit 1 of V,
  // and its clamp is decided on V itself, beside the increment.
  function automatic logic signed [FineWidth-1:0] round_clamp(input logic signed [SumWidth-1:0] sum,
                                                              input logic fine);
    logic signed [FineWidth-1:0] rounded;
    if (fine) begin
      if (sum > FineMax) begin
        return FineMax[FineWidth-1:0];
      end else if (sum < FineMin) begin
        return FineMin[FineWidth-1:0];
      end
      return sum[FineWidth-1:0];
    end
    rounded = sum[FineWidth+FineBits-1:FineBits] + FineWidth'(sum[FineBits-1]);
    if (sum >= CoarseOver) begin
      return SampleMax;
    end else if (sum < CoarseUnder) begin
      return SampleMin;
    end
    return rounded;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[AddStage+1]) begin
      sample_i_q <= round_clamp(sum_i_q, align_farrow_fine);
      sample_q_q <= round_clamp(sum_q_q, align_farrow_fine);
    end
  end

  assign farrow_align_valid = valid_q[Latency];
  assign farrow_align_i = sample_i_q;
  assign farrow_align_q = sample_q_q;

endmodule
