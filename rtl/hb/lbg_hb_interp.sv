// Polyphase half-band interpolator by two. The even phase is the tap line delayed by
// HbTaps/2 samples and the odd phase a symmetric FIR with one multiplier per unique tap.
// Every product is split at bit 17 into a low and a high part that are summed in two narrow
// trees, so no add is wider than 22 bits and the rounding stays exact. The large build emits
// both phases as one beat and the small build emits them on two consecutive clocks.
module lbg_hb_interp
  import lbg_pkg::*;
  import lbg_hb_coeffs_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      chain_hb_clear,
    input  logic      chain_hb_valid,
    input  lbg_iq_t   chain_hb_data,
    output logic      hb_cfr_valid,
    output lbg_beat_t hb_cfr_data
);

  localparam int unsigned Components = 2;
  localparam int unsigned PreWidth = SampleWidth + 1;
  localparam int unsigned ProductWidth = PreWidth + HbCoeffWidth;
  localparam int unsigned Leaves = HbUniqueTaps + 1;
  localparam int unsigned TreeLevels = $clog2(Leaves);
  localparam int unsigned LowWidth = HbCoeffFrac + TreeLevels;
  localparam int unsigned HighWidth = ProductWidth - HbCoeffFrac + TreeLevels;
  localparam int unsigned SumWidth = HighWidth;
  localparam logic [LowWidth-1:0] RoundHalf = LowWidth'(1) << (HbCoeffFrac - 1);
  localparam logic signed [SumWidth-1:0] SampleMax = SumWidth'((1 << (SampleWidth - 1)) - 1);
  localparam logic signed [SumWidth-1:0] SampleMin = -SumWidth'(1 << (SampleWidth - 1));

  // Pipeline stages after the tap line
  localparam int unsigned StagePre = 0;
  localparam int unsigned StageProduct = 1;
  localparam int unsigned StageTree = StageProduct + 1;
  localparam int unsigned StageRound = StageTree + TreeLevels;
  localparam int unsigned StageSat = StageRound + 1;
  localparam int unsigned Stages = StageSat + 1;

  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef sample_t [Components-1:0] pair_t;

  // Valid pipeline
  logic              tap_valid_q;
  logic [Stages-1:0] stage_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_q   <= 1'b0;
      stage_valid_q <= '0;
    end else if (chain_hb_clear) begin
      tap_valid_q   <= 1'b0;
      stage_valid_q <= '0;
    end else begin
      tap_valid_q   <= chain_hb_valid;
      stage_valid_q <= {stage_valid_q[Stages-2:0], tap_valid_q};
    end
  end

  // Tap line, x[k - j] in entry j after input k
  pair_t [HbTaps-1:0] taps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q <= '0;
    end else if (chain_hb_clear) begin
      taps_q <= '0;
    end else if (chain_hb_valid) begin
      taps_q <= {taps_q[HbTaps-2:0], pair_t'(chain_hb_data)};
    end
  end

  // Symmetric pre-add and the even phase
  logic signed [HbUniqueTaps-1:0][Components-1:0][PreWidth-1:0] pre_q;
  pair_t                                                        even_pre_q;

  always_ff @(posedge clk) begin
    if (tap_valid_q) begin
      for (int j = 0; j < HbUniqueTaps; j++) begin
        for (int c = 0; c < Components; c++) begin
          pre_q[j][c] <= PreWidth'(taps_q[j][c]) + PreWidth'(taps_q[HbTaps-1-j][c]);
        end
      end
      even_pre_q <= taps_q[HbTaps/2];
    end
  end

  // Products, one multiplier per unique tap and component
  logic signed [HbUniqueTaps-1:0][Components-1:0][ProductWidth-1:0] product_q;
  pair_t                                                            even_product_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[StagePre]) begin
      for (int j = 0; j < HbUniqueTaps; j++) begin
        for (int c = 0; c < Components; c++) begin
          product_q[j][c] <= $signed(pre_q[j][c]) * $signed(HbCoeffs[j]);
        end
      end
      even_product_q <= even_pre_q;
    end
  end

  // Adder trees, one level per stage. Level 0 splits every product at bit 17 and adds the
  // rounding half as an extra low leaf.
  logic        [TreeLevels:0][Leaves-1:0][Components-1:0][ LowWidth-1:0] low_tree;
  logic signed [TreeLevels:0][Leaves-1:0][Components-1:0][HighWidth-1:0] high_tree;
  pair_t       [TreeLevels:0]                                            even_tree;

  for (genvar c = 0; c < Components; c++) begin : g_leaf
    for (genvar j = 0; j < HbUniqueTaps; j++) begin : g_product
      assign low_tree[0][j][c]  = LowWidth'(product_q[j][c][HbCoeffFrac-1:0]);
      assign high_tree[0][j][c] = HighWidth'($signed(product_q[j][c][ProductWidth-1:HbCoeffFrac]));
    end
    assign low_tree[0][HbUniqueTaps][c]  = RoundHalf;
    assign high_tree[0][HbUniqueTaps][c] = '0;
  end

  assign even_tree[0] = even_product_q;

  for (genvar l = 1; l <= TreeLevels; l++) begin : g_level
    for (genvar n = 0; n < Leaves; n++) begin : g_node
      for (genvar c = 0; c < Components; c++) begin : g_component
        logic        [ LowWidth-1:0] low_sum_d;
        logic signed [HighWidth-1:0] high_sum_d;

        if (2 * n + 1 < Leaves) begin : g_pair
          assign low_sum_d  = low_tree[l-1][2*n][c] + low_tree[l-1][2*n+1][c];
          assign high_sum_d = high_tree[l-1][2*n][c] + high_tree[l-1][2*n+1][c];
        end else if (2 * n < Leaves) begin : g_single
          assign low_sum_d  = low_tree[l-1][2*n][c];
          assign high_sum_d = high_tree[l-1][2*n][c];
        end else begin : g_empty
          assign low_sum_d  = '0;
          assign high_sum_d = '0;
        end

        always_ff @(posedge clk) begin
          if (stage_valid_q[StageProduct+l-1]) begin
            low_tree[l][n][c]  <= low_sum_d;
            high_tree[l][n][c] <= high_sum_d;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid_q[StageProduct+l-1]) begin
        even_tree[l] <= even_tree[l-1];
      end
    end
  end

  // Round, the low sum carries into the high sum
  logic signed [Components-1:0][SumWidth-1:0] odd_round_q;
  pair_t                                      even_round_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[StageRound-1]) begin
      for (int c = 0; c < Components; c++) begin
        odd_round_q[c] <= high_tree[TreeLevels][0][c] +
                          SumWidth'(low_tree[TreeLevels][0][c][LowWidth-1:HbCoeffFrac]);
      end
      even_round_q <= even_tree[TreeLevels];
    end
  end

  // Saturate to 16 bits
  pair_t odd_sat_q;
  pair_t even_sat_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[StageSat-1]) begin
      for (int c = 0; c < Components; c++) begin
        if ($signed(odd_round_q[c]) > SampleMax) begin
          odd_sat_q[c] <= SampleMax[SampleWidth-1:0];
        end else if ($signed(odd_round_q[c]) < SampleMin) begin
          odd_sat_q[c] <= SampleMin[SampleWidth-1:0];
        end else begin
          odd_sat_q[c] <= odd_round_q[c][SampleWidth-1:0];
        end
      end
      even_sat_q <= even_round_q;
    end
  end

  // Output beat
  lbg_beat_t out_data_q;
  logic      out_valid_q;

  if (Lanes == 2) begin : g_two_lanes
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
      end else if (chain_hb_clear) begin
        out_valid_q <= 1'b0;
      end else begin
        out_valid_q <= stage_valid_q[StageSat];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid_q[StageSat]) begin
        out_data_q <= {lbg_iq_t'(odd_sat_q), lbg_iq_t'(even_sat_q)};
      end
    end
  end else begin : g_one_lane
    // The even sample leaves first, the odd one on the next clock while the saturation
    // stage still holds it, which the input gap guarantees.
    logic odd_pending_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q   <= 1'b0;
        odd_pending_q <= 1'b0;
      end else if (chain_hb_clear) begin
        out_valid_q   <= 1'b0;
        odd_pending_q <= 1'b0;
      end else begin
        out_valid_q   <= stage_valid_q[StageSat] | odd_pending_q;
        odd_pending_q <= stage_valid_q[StageSat];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid_q[StageSat]) begin
        out_data_q <= lbg_beat_t'(even_sat_q);
      end else if (odd_pending_q) begin
        out_data_q <= lbg_beat_t'(odd_sat_q);
      end
    end
  end

  assign hb_cfr_valid = out_valid_q;
  assign hb_cfr_data  = out_data_q;

  // Only the carry bits of the final low sum and the first node of the last level are used
  logic [Components-1:0][HbCoeffFrac-1:0] unused_low_fraction;
  logic [Leaves-1:1][Components-1:0][LowWidth-1:0] unused_low_nodes;
  logic [Leaves-1:1][Components-1:0][HighWidth-1:0] unused_high_nodes;

  for (genvar c = 0; c < Components; c++) begin : g_unused
    assign unused_low_fraction[c] = low_tree[TreeLevels][0][c][HbCoeffFrac-1:0];
  end

  assign unused_low_nodes  = low_tree[TreeLevels][Leaves-1:1];
  assign unused_high_nodes = high_tree[TreeLevels][Leaves-1:1];

endmodule
