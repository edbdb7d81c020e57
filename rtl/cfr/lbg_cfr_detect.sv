// Peak detector and amplitude computation of one CFR stage.
// Each beat we interpolate the midpoints of the newest samples, square every grid point of
// that group and test the group before it for local maxima, since a group needs q one point
// beyond its last. The largest local maximum goes through the reciprocal square root and two
// multiplier stages and leaves, with the rest of its beat, exactly DetectLatency clocks after
// the window that completed it.
module lbg_cfr_detect
  import lbg_pkg::*;
#(
    localparam int unsigned WindowSamples = Lanes + 3,
    localparam int unsigned CentreWidth = 2,
    localparam int unsigned TapWidth = 9,
    localparam int unsigned DropWidth = 2
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            stage_detect_clear,
    input  logic                            stage_detect_valid_q1,
    input  lbg_iq_t     [WindowSamples-1:0] stage_detect_window_q1,
    input  logic                            stage_detect_enable_q1,
    input  logic        [  SampleWidth-1:0] stage_detect_threshold_q1,
    output logic                            detect_stage_valid_q29,
    output logic                            detect_stage_enable_q29,
    output logic                            detect_stage_peak_q29,
    output lbg_iq_t                         detect_stage_amplitude_q29,
    output logic signed [     TapWidth-1:0] detect_stage_start_q29,
    output logic        [    DropWidth-1:0] detect_stage_dropped_q29
);

  localparam int unsigned Points = 2 * Lanes;
  localparam int unsigned LookaheadBeats = 2 / Lanes;
  localparam int unsigned FillWidth = 2;
  localparam int unsigned PairWidth = SampleWidth + 1;
  localparam int unsigned NineWidth = PairWidth + 4;
  localparam int unsigned EightWidth = PairWidth + 1;
  localparam int unsigned TotalWidth = NineWidth + 1;
  localparam int unsigned MidShift = 4;
  localparam int unsigned SquareWidth = 2 * SampleWidth;
  localparam int unsigned PowerWidth = 32;
  localparam int unsigned ScaleWidth = SampleWidth + RecipMantWidth;
  localparam int unsigned GainWidth = 16;
  localparam int unsigned GainOne = 1 << GainWidth;
  localparam int unsigned ShiftedWidth = GainWidth + 1;
  localparam int unsigned AmpProductWidth = SampleWidth + GainWidth + 1;
  localparam int unsigned AmpShift = 16;
  localparam int unsigned RecipIn = 9;
  localparam int unsigned RecipOut = RecipIn + RecipLatency;
  localparam int unsigned DetectLatency = 29;
  localparam int unsigned ValidDepth = DetectLatency;
  localparam int signed SampleMax = 32767;
  localparam int signed SampleMin = -32768;

  if (RecipOut + 6 != DetectLatency) begin : g_latency_check
    $error("lbg_cfr_detect stage offsets do not add up to DetectLatency");
  end

  typedef logic [PowerWidth-1:0] power_t;

  // Peak candidate carried through selection and scaling
  typedef struct packed {
    logic                   peak;
    power_t                 power;
    lbg_iq_t                value;
    logic [CentreWidth-1:0] centre;
  } cand_t;

  // Beat sideband that rides along the reciprocal, the threshold is dropped after its product
  typedef struct packed {
    logic                   enable;
    logic                   peak;
    lbg_iq_t                value;
    logic [CentreWidth-1:0] centre;
    logic [DropWidth-1:0]   dropped;
  } tail_t;

  typedef struct packed {
    tail_t                  tail;
    logic [SampleWidth-1:0] threshold;
  } side_t;

  function automatic logic signed [SampleWidth-1:0] clamp_midpoint(
      input logic signed [TotalWidth-1:0] value);
    if (value > TotalWidth'(SampleMax)) begin
      clamp_midpoint = SampleWidth'(SampleMax);
    end else if (value < TotalWidth'(SampleMin)) begin
      clamp_midpoint = SampleWidth'(SampleMin);
    end else begin
      clamp_midpoint = value[SampleWidth-1:0];
    end
  endfunction

  // Valid and control pipeline
  logic [ValidDepth:2] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (stage_detect_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ValidDepth-1:2], stage_detect_valid_q1};
    end
  end

  // Groups before sample 0 are masked until enough beats have arrived
  logic [FillWidth-1:0] fill_q;
  logic                 mask_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (stage_detect_clear) begin
      fill_q <= '0;
    end else if (stage_detect_valid_q1 && (fill_q != FillWidth'(LookaheadBeats))) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // Midpoint interpolator, sample s of the new group pairs with window entries from L+2-s
  logic signed [      Lanes-1:0][PairWidth-1:0] pair_inner_i_q2;
  logic signed [      Lanes-1:0][PairWidth-1:0] pair_inner_q_q2;
  logic signed [      Lanes-1:0][PairWidth-1:0] pair_outer_i_q2;
  logic signed [      Lanes-1:0][PairWidth-1:0] pair_outer_q_q2;
  lbg_iq_t     [      Lanes-1:0]                sample_q2;
  logic        [SampleWidth-1:0]                threshold_q2;
  power_t                                       threshold_square_q2;
  logic                                         enable_q2;

  always_ff @(posedge clk) begin
    if (stage_detect_valid_q1) begin
      for (int s = 0; s < Lanes; s++) begin
        pair_inner_i_q2[s] <= PairWidth'(stage_detect_window_q1[Lanes+1-s].i) +
            PairWidth'(stage_detect_window_q1[Lanes-s].i);
        pair_inner_q_q2[s] <= PairWidth'(stage_detect_window_q1[Lanes+1-s].q) +
            PairWidth'(stage_detect_window_q1[Lanes-s].q);
        pair_outer_i_q2[s] <= PairWidth'(stage_detect_window_q1[Lanes+2-s].i) +
            PairWidth'(stage_detect_window_q1[Lanes-1-s].i);
        pair_outer_q_q2[s] <= PairWidth'(stage_detect_window_q1[Lanes+2-s].q) +
            PairWidth'(stage_detect_window_q1[Lanes-1-s].q);
        sample_q2[s] <= stage_detect_window_q1[Lanes+1-s];
      end
      threshold_q2 <= stage_detect_threshold_q1;
      threshold_square_q2 <= stage_detect_threshold_q1 * stage_detect_threshold_q1;
      enable_q2 <= stage_detect_enable_q1;
      mask_q2 <= (fill_q != FillWidth'(LookaheadBeats));
    end
  end

  // Nine times the inner pair, eight minus the outer pair
  logic signed [      Lanes-1:0][ NineWidth-1:0] nine_i_q3;
  logic signed [      Lanes-1:0][ NineWidth-1:0] nine_q_q3;
  logic signed [      Lanes-1:0][EightWidth-1:0] eight_i_q3;
  logic signed [      Lanes-1:0][EightWidth-1:0] eight_q_q3;
  lbg_iq_t     [      Lanes-1:0]                 sample_q3;
  logic        [SampleWidth-1:0]                 threshold_q3;
  power_t                                        threshold_square_q3;
  logic                                          enable_q3;
  logic                                          mask_q3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int s = 0; s < Lanes; s++) begin
        nine_i_q3[s] <= (NineWidth'($signed(
            pair_inner_i_q2[s]
        )) <<< 3) + NineWidth'($signed(
            pair_inner_i_q2[s]
        ));
        nine_q_q3[s] <= (NineWidth'($signed(
            pair_inner_q_q2[s]
        )) <<< 3) + NineWidth'($signed(
            pair_inner_q_q2[s]
        ));
        eight_i_q3[s] <= EightWidth'(8) - EightWidth'($signed(pair_outer_i_q2[s]));
        eight_q_q3[s] <= EightWidth'(8) - EightWidth'($signed(pair_outer_q_q2[s]));
      end
      sample_q3 <= sample_q2;
      threshold_q3 <= threshold_q2;
      threshold_square_q3 <= threshold_square_q2;
      enable_q3 <= enable_q2;
      mask_q3 <= mask_q2;
    end
  end

  // Midpoint sum, floor by 16 and saturation
  lbg_iq_t [      Lanes-1:0] midpoint_q4;
  lbg_iq_t [      Lanes-1:0] sample_q4;
  logic    [SampleWidth-1:0] threshold_q4;
  power_t                    threshold_square_q4;
  logic                      enable_q4;
  logic                      mask_q4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int s = 0; s < Lanes; s++) begin
        midpoint_q4[s].i <= clamp_midpoint(
            (TotalWidth'($signed(nine_i_q3[s])) + TotalWidth'($signed(eight_i_q3[s]))) >>> MidShift
        );
        midpoint_q4[s].q <= clamp_midpoint(
            (TotalWidth'($signed(nine_q_q3[s])) + TotalWidth'($signed(eight_q_q3[s]))) >>> MidShift
        );
      end
      sample_q4 <= sample_q3;
      threshold_q4 <= threshold_q3;
      threshold_square_q4 <= threshold_square_q3;
      enable_q4 <= enable_q3;
      mask_q4 <= mask_q3;
    end
  end

  // Grid values of the new group, samples at even points
  lbg_iq_t [Points-1:0] grid_q4;

  always_comb begin
    for (int s = 0; s < Lanes; s++) begin
      grid_q4[2*s]   = sample_q4[s];
      grid_q4[2*s+1] = midpoint_q4[s];
    end
  end

  // Squares
  logic    [     Points-1:0][SquareWidth-1:0] square_i_q5;
  logic    [     Points-1:0][SquareWidth-1:0] square_q_q5;
  lbg_iq_t [     Points-1:0]                  grid_q5;
  logic    [SampleWidth-1:0]                  threshold_q5;
  power_t                                     threshold_square_q5;
  logic                                       enable_q5;
  logic                                       mask_q5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int p = 0; p < Points; p++) begin
        square_i_q5[p] <= SquareWidth'(grid_q4[p].i * grid_q4[p].i);
        square_q_q5[p] <= SquareWidth'(grid_q4[p].q * grid_q4[p].q);
      end
      grid_q5 <= grid_q4;
      threshold_q5 <= threshold_q4;
      threshold_square_q5 <= threshold_square_q4;
      enable_q5 <= enable_q4;
      mask_q5 <= mask_q4;
    end
  end

  // Squared magnitude, zero for grid points before sample 0
  power_t  [     Points-1:0] power_q6;
  lbg_iq_t [     Points-1:0] grid_q6;
  logic    [SampleWidth-1:0] threshold_q6;
  power_t                    threshold_square_q6;
  logic                      enable_q6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      for (int p = 0; p < Points; p++) begin
        power_q6[p] <= mask_q5 ? '0 : square_i_q5[p] + square_q_q5[p];
      end
      grid_q6 <= grid_q5;
      threshold_q6 <= threshold_q5;
      threshold_square_q6 <= threshold_square_q5;
      enable_q6 <= enable_q5;
    end
  end

  // Group under test and the last point before it, zero history after a clear
  power_t  [Points-1:0] test_power_q;
  lbg_iq_t [Points-1:0] test_grid_q;
  power_t               before_power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_power_q   <= '0;
      test_grid_q    <= '0;
      before_power_q <= '0;
    end else if (stage_detect_clear) begin
      test_power_q   <= '0;
      test_grid_q    <= '0;
      before_power_q <= '0;
    end else if (valid_q[6]) begin
      test_power_q   <= power_q6;
      test_grid_q    <= grid_q6;
      before_power_q <= test_power_q[Points-1];
    end
  end

  // Local-maximum test and centre rule
  power_t [Points-1:0] left_power;
  power_t [Points-1:0] right_power;
  cand_t  [Points-1:0] test_cand;

  always_comb begin
    for (int p = 0; p < Points; p++) begin
      left_power[p] = (p == 0) ? before_power_q : test_power_q[(p+Points-1)%Points];
      right_power[p] = (p == Points - 1) ? power_q6[0] : test_power_q[(p+1)%Points];
      test_cand[p].peak = enable_q6 && (test_power_q[p] > threshold_square_q6) &&
          (test_power_q[p] > left_power[p]) && (test_power_q[p] >= right_power[p]);
      test_cand[p].power = test_power_q[p];
      test_cand[p].value = test_grid_q[p];
      if ((p % 2 == 1) && (left_power[p] < right_power[p])) begin
        test_cand[p].centre = CentreWidth'(p / 2 + 1);
      end else begin
        test_cand[p].centre = CentreWidth'(p / 2);
      end
    end
  end

  cand_t [     Points-1:0] cand_q7;
  logic  [SampleWidth-1:0] threshold_q7;
  logic                    enable_q7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      cand_q7 <= test_cand;
      threshold_q7 <= threshold_q6;
      enable_q7 <= enable_q6;
    end
  end

  // Selection, the later candidate wins only when strictly larger
  function automatic cand_t pick(input cand_t early, input cand_t late);
    if (late.peak && (!early.peak || (late.power > early.power))) begin
      pick = late;
    end else begin
      pick = early;
    end
  endfunction

  logic [DropWidth-1:0] found;

  always_comb begin
    found = '0;
    for (int p = 0; p < Points; p++) begin
      found = found + DropWidth'(cand_q7[p].peak);
    end
  end

  cand_t [      Lanes-1:0] pick_q8;
  logic  [  DropWidth-1:0] dropped_q8;
  logic  [SampleWidth-1:0] threshold_q8;
  logic                    enable_q8;

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      for (int h = 0; h < Lanes; h++) begin
        pick_q8[h] <= pick(cand_q7[2*h], cand_q7[2*h+1]);
      end
      dropped_q8 <= (found == '0) ? '0 : found - 1'b1;
      threshold_q8 <= threshold_q7;
      enable_q8 <= enable_q7;
    end
  end

  cand_t                   winner;
  cand_t                   winner_q9;
  logic  [  DropWidth-1:0] dropped_q9;
  logic  [SampleWidth-1:0] threshold_q9;
  logic                    enable_q9;

  if (Lanes > 1) begin : g_pick_pair
    assign winner = pick(pick_q8[0], pick_q8[Lanes-1]);
  end else begin : g_pick_single
    assign winner = pick_q8[0];
  end

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      winner_q9 <= winner;
      dropped_q9 <= dropped_q8;
      threshold_q9 <= threshold_q8;
      enable_q9 <= enable_q8;
    end
  end

  // Reciprocal square root of the peak power. It runs every clock, so the result of the
  // operand sampled at the end of clock RecipIn is read RecipLatency clocks later.
  logic [ RecipMantWidth-1:0] recip_mantissa;
  logic [RecipShiftWidth-1:0] recip_shift;

  lbg_recip #(
      .Rsqrt(1'b1)
  ) u_recip (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (1'b1),
      .operand (winner_q9.power),
      .mantissa(recip_mantissa),
      .shift   (recip_shift)
  );

  side_t side_q9;
  side_t side_q  [RecipIn+1:RecipOut];

  assign side_q9 = '{
          tail: '{
              enable: enable_q9,
              peak: winner_q9.peak,
              value: winner_q9.value,
              centre: winner_q9.centre,
              dropped: dropped_q9
          },
          threshold: threshold_q9
      };

  always_ff @(posedge clk) begin
    if (valid_q[RecipIn]) begin
      side_q[RecipIn+1] <= side_q9;
    end
    for (int d = RecipIn + 2; d <= RecipOut; d++) begin
      if (valid_q[d-1]) begin
        side_q[d] <= side_q[d-1];
      end
    end
  end

  // Register the reciprocal
  logic  [ RecipMantWidth-1:0] mantissa_q24;
  logic  [RecipShiftWidth-1:0] shift_q24;
  side_t                       side_q24;

  always_ff @(posedge clk) begin
    if (valid_q[RecipOut]) begin
      mantissa_q24 <= recip_mantissa;
      shift_q24 <= recip_shift;
      side_q24 <= side_q[RecipOut];
    end
  end

  // Threshold times the reciprocal
  logic  [     ScaleWidth-1:0] scale_q25;
  logic  [RecipShiftWidth-1:0] shift_q25;
  tail_t                       side_q25;

  always_ff @(posedge clk) begin
    if (valid_q[RecipOut+1]) begin
      scale_q25 <= side_q24.threshold * mantissa_q24;
      shift_q25 <= shift_q24;
      side_q25  <= side_q24.tail;
    end
  end

  // Floor by 2^(e+1), held below 2^17 because only values up to 2^16 matter
  logic [ScaleWidth-1:0] scale_shifted;
  logic [ShiftedWidth-1:0] shifted_q26;
  tail_t side_q26;

  assign scale_shifted = scale_q25 >> (shift_q25 + 1'b1);

  always_ff @(posedge clk) begin
    if (valid_q[RecipOut+2]) begin
      if (scale_shifted[ScaleWidth-1:ShiftedWidth] != '0) begin
        shifted_q26 <= '1;
      end else begin
        shifted_q26 <= scale_shifted[ShiftedWidth-1:0];
      end
      side_q26 <= side_q25;
    end
  end

  // Gain
  logic  [GainWidth-1:0] gain_q27;
  tail_t                 side_q27;

  always_ff @(posedge clk) begin
    if (valid_q[RecipOut+3]) begin
      if (shifted_q26 == '0) begin
        gain_q27 <= '1;
      end else if (shifted_q26 >= ShiftedWidth'(GainOne)) begin
        gain_q27 <= '0;
      end else begin
        gain_q27 <= GainWidth'(ShiftedWidth'(GainOne) - shifted_q26);
      end
      side_q27 <= side_q26;
    end
  end

  // Amplitude products
  logic signed [AmpProductWidth-1:0] amp_product_i_q28;
  logic signed [AmpProductWidth-1:0] amp_product_q_q28;
  logic                              enable_q28;
  logic                              peak_q28;
  logic        [    CentreWidth-1:0] centre_q28;
  logic        [      DropWidth-1:0] dropped_q28;

  always_ff @(posedge clk) begin
    if (valid_q[RecipOut+4]) begin
      amp_product_i_q28 <= side_q27.value.i * $signed({1'b0, gain_q27});
      amp_product_q_q28 <= side_q27.value.q * $signed({1'b0, gain_q27});
      enable_q28 <= side_q27.enable;
      peak_q28 <= side_q27.peak;
      centre_q28 <= side_q27.centre;
      dropped_q28 <= side_q27.dropped;
    end
  end

  // Rounded amplitude, which stays within 16 bits because the gain is below one. The CPG start
  // tap is the negated centre, formed here so that its broadcast to every CPG leaves a flop.
  logic signed [AmpProductWidth-AmpShift-1:0] amp_i;
  logic signed [AmpProductWidth-AmpShift-1:0] amp_q;
  logic                                       unused_amp_sign;

  assign unused_amp_sign = amp_i[SampleWidth] ^ amp_q[SampleWidth];

  assign amp_i = amp_product_i_q28[AmpProductWidth-1:AmpShift] +
      (AmpProductWidth - AmpShift)'(amp_product_i_q28[AmpShift-1]);
  assign amp_q = amp_product_q_q28[AmpProductWidth-1:AmpShift] +
      (AmpProductWidth - AmpShift)'(amp_product_q_q28[AmpShift-1]);

  always_ff @(posedge clk) begin
    if (valid_q[RecipOut+5]) begin
      detect_stage_amplitude_q29.i <= amp_i[SampleWidth-1:0];
      detect_stage_amplitude_q29.q <= amp_q[SampleWidth-1:0];
      detect_stage_enable_q29 <= enable_q28;
      detect_stage_peak_q29 <= peak_q28;
      detect_stage_start_q29 <= -TapWidth'(centre_q28);
      detect_stage_dropped_q29 <= dropped_q28;
    end
  end

  assign detect_stage_valid_q29 = valid_q[DetectLatency];

endmodule
