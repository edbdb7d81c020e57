// Quality monitor of one processed capture: NMSE, adjacent-channel power and the reference
// energy as base-2 logarithms. We sum the energy of x and e over every beat, and filter ml with
// the programmable symmetric channel filter to sum the power of its output (inside) and of the
// centre-tap sample minus the output (outside), counting only outputs whose span lies in the
// capture. After the last beat a leading-zero count and an interpolated table turn the four
// sums into logarithms, and the figures are their differences.
module lbg_quality
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
#(
    // Unique coefficients of the channel filter, a power of two
    parameter int unsigned Taps = QualityTaps
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  lbg_ml_beat_t                                  model_quality_beat,
    input  logic signed  [Taps-1:0][QualityCoefWidth-1:0] regs_quality_taps,
    output logic                                          quality_adapt_done,
    output lbg_quality_t                                  quality_adapt_result
);

  // Channel filter
  localparam int unsigned FilterTaps = 2 * Taps - 1;
  localparam int unsigned Centre = Taps - 1;
  localparam int unsigned FillWidth = $clog2(FilterTaps + 1);
  localparam logic [FillWidth-1:0] FillFull = FillWidth'(FilterTaps);
  localparam int unsigned CoefFrac = QualityCoefWidth - 1;
  localparam int unsigned PreWidth = SampleWidth + 1;
  localparam int unsigned ProductWidth = PreWidth + QualityCoefWidth;
  localparam int unsigned ProductDrop = 8;
  localparam int unsigned TermWidth = ProductWidth - ProductDrop;
  localparam int unsigned TreeLevels = $clog2(Taps);
  localparam int unsigned SumWidth = TermWidth + TreeLevels;
  localparam int unsigned OutDrop = CoefFrac - ProductDrop;
  localparam int unsigned ScaledWidth = SumWidth - OutDrop;
  localparam int unsigned OutWidth = SampleWidth + 1;
  localparam logic signed [SumWidth-1:0] OutRound = SumWidth'(1) << (OutDrop - 1);
  localparam logic signed [ScaledWidth-1:0] OutMax = ScaledWidth'((1 << (OutWidth - 1)) - 1);
  localparam logic signed [ScaledWidth-1:0] OutMin = -ScaledWidth'(1 << (OutWidth - 1));

  // Energy channels, every component sign-extended to the width of the outside sample
  localparam int unsigned Channels = 4;
  localparam int unsigned ChannelRef = 0;
  localparam int unsigned ChannelErr = 1;
  localparam int unsigned ChannelIn = 2;
  localparam int unsigned ChannelOut = 3;
  localparam int unsigned ComponentWidth = OutWidth + 1;
  localparam int unsigned SquareWidth = 2 * ComponentWidth;
  localparam int unsigned EnergyWidth = 48;
  localparam int unsigned LowWidth = EnergyWidth / 2;
  localparam int unsigned HighWidth = EnergyWidth - LowWidth;
  localparam int unsigned PairHighWidth = SquareWidth - LowWidth + 1;

  // Logarithm
  localparam int unsigned LogGroupWidth = 16;
  localparam int unsigned LogGroups = EnergyWidth / LogGroupWidth;
  localparam int unsigned SkipWidth = $clog2(LogGroups);
  localparam int unsigned FineWidth = $clog2(LogGroupWidth);
  localparam int unsigned LeadWidth = SkipWidth + FineWidth;
  localparam int unsigned IndexWidth = 5;
  localparam int unsigned InterpWidth = 8;
  localparam int unsigned TableWidth = 13;
  localparam int unsigned SlopeWidth = 8;
  localparam int unsigned LogFrac = 8;
  localparam int unsigned TableDrop = 4;
  localparam int unsigned MantTop = EnergyWidth - 2;
  localparam int unsigned MantKeep = IndexWidth + InterpWidth;
  localparam int unsigned InterpSumWidth = TableWidth + 1;
  localparam logic [LeadWidth-1:0] TopBit = LeadWidth'(EnergyWidth - 1);
  localparam logic [InterpSumWidth-1:0] TableRound = InterpSumWidth'(1) << (TableDrop - 1);
  localparam lbg_log2_t LogZero = 16'sh8000;
  localparam lbg_log2_t LogNoReference = 16'sh7FFF;

  // Stage numbers of the beat pipeline
  localparam int unsigned StageHistory = 1;
  localparam int unsigned StageProduct = 3;
  localparam int unsigned StageRound = StageProduct + TreeLevels + 1;
  localparam int unsigned StageMask = StageRound + 2;
  localparam int unsigned StageSquare = StageMask + 1;
  localparam int unsigned StageLast = StageSquare + 4;

  // floor(4096 * log2(1 + i/32) + 1/2), entry 0 last
  localparam logic [(1 << IndexWidth):0][TableWidth-1:0] LogTable = {
    13'd4096,
    13'd4003,
    13'd3908,
    13'd3812,
    13'd3715,
    13'd3615,
    13'd3514,
    13'd3412,
    13'd3307,
    13'd3200,
    13'd3092,
    13'd2982,
    13'd2869,
    13'd2754,
    13'd2637,
    13'd2518,
    13'd2396,
    13'd2272,
    13'd2145,
    13'd2015,
    13'd1882,
    13'd1746,
    13'd1607,
    13'd1465,
    13'd1319,
    13'd1169,
    13'd1016,
    13'd858,
    13'd696,
    13'd530,
    13'd358,
    13'd182,
    13'd0
  };

  function automatic logic [(1 << IndexWidth)-1:0][SlopeWidth-1:0] log_slopes();
    for (int i = 0; i < (1 << IndexWidth); i++) begin
      log_slopes[i] = SlopeWidth'(LogTable[i+1] - LogTable[i]);
    end
  endfunction

  localparam logic [(1 << IndexWidth)-1:0][SlopeWidth-1:0] LogSlope = log_slopes();
  localparam logic [(1 << IndexWidth)-1:0][TableWidth-1:0] LogBase = LogTable[(1<<IndexWidth)-1:0];

  // Leading zeros of a nonzero 16-bit group
  function automatic logic [FineWidth-1:0] group_lead(input logic [LogGroupWidth-1:0] value);
    logic [3:0] nibble;
    logic [1:0] base;
    if (value[15:8] != '0) begin
      base   = value[15:12] != '0 ? 2'd0 : 2'd1;
      nibble = value[15:12] != '0 ? value[15:12] : value[11:8];
    end else begin
      base   = value[7:4] != '0 ? 2'd2 : 2'd3;
      nibble = value[7:4] != '0 ? value[7:4] : value[3:0];
    end
    casez (nibble)
      4'b1???: group_lead = {base, 2'd0};
      4'b01??: group_lead = {base, 2'd1};
      4'b001?: group_lead = {base, 2'd2};
      default: group_lead = {base, 2'd3};
    endcase
  endfunction

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic counted;
  } stage_flags_t;

  // Beat flags through the pipeline, one stage a clock
  stage_flags_t flags_q[StageLast];

  // Stage 0: beat register
  lbg_iq_t      x_q0;
  lbg_iq_t      ml_q0;
  lbg_iq_t      e_q0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q[0] <= '0;
    end else begin
      flags_q[0].valid <= model_quality_beat.valid;
      flags_q[0].first <= model_quality_beat.valid && model_quality_beat.first;
      flags_q[0].last <= model_quality_beat.valid && model_quality_beat.last;
      flags_q[0].counted <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (model_quality_beat.valid) begin
      x_q0  <= model_quality_beat.x;
      ml_q0 <= model_quality_beat.ml;
      e_q0  <= model_quality_beat.e;
    end
  end

  // Stage 1: filter history and the count of beats it holds
  lbg_iq_t [FilterTaps-1:0] history_q1;
  logic    [ FillWidth-1:0] fill_q1;
  logic    [ FillWidth-1:0] fill_d1;

  always_comb begin
    if (flags_q[0].first) begin
      fill_d1 = FillWidth'(1);
    end else if (fill_q1 == FillFull) begin
      fill_d1 = FillFull;
    end else begin
      fill_d1 = fill_q1 + FillWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q1 <= '0;
    end else if (flags_q[0].valid) begin
      fill_q1 <= fill_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (flags_q[0].valid) begin
      history_q1 <= {history_q1[FilterTaps-2:0], ml_q0};
    end
  end

  // An output counts once the history holds a whole span of this capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q[StageHistory] <= '0;
    end else begin
      flags_q[StageHistory] <= flags_q[0];
      flags_q[StageHistory].counted <= flags_q[0].valid && fill_d1 == FillFull;
    end
  end

  for (genvar s = StageHistory + 1; s < StageLast; s++) begin : g_flags
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flags_q[s] <= '0;
      end else begin
        flags_q[s] <= flags_q[s-1];
      end
    end
  end

  // x and e, and the centre-tap sample, wait for the filter output
  lbg_iq_t x_q[StageHistory:StageMask-1];
  lbg_iq_t e_q[StageHistory:StageMask-1];
  lbg_iq_t centre_q[StageHistory+1:StageMask-1];

  always_ff @(posedge clk) begin
    if (flags_q[0].valid) begin
      x_q[StageHistory] <= x_q0;
      e_q[StageHistory] <= e_q0;
    end
    for (int s = StageHistory + 1; s < StageMask; s++) begin
      if (flags_q[s-1].valid) begin
        x_q[s] <= x_q[s-1];
        e_q[s] <= e_q[s-1];
      end
    end
    if (flags_q[StageHistory].valid) begin
      centre_q[StageHistory+1] <= history_q1[Centre];
    end
    for (int s = StageHistory + 2; s < StageMask; s++) begin
      if (flags_q[s-1].valid) begin
        centre_q[s] <= centre_q[s-1];
      end
    end
  end

  // Coefficients, loaded together with the pre-adds of a capture's first beat, so the last
  // products of the previous capture still use its own coefficients
  logic signed [Taps-1:0][QualityCoefWidth-1:0] taps_q2;

  always_ff @(posedge clk) begin
    if (flags_q[StageHistory].first) begin
      taps_q2 <= regs_quality_taps;
    end
  end

  // Stage 2: symmetric pre-adds
  logic signed [Taps-1:0][PreWidth-1:0] pre_i_q2;
  logic signed [Taps-1:0][PreWidth-1:0] pre_q_q2;

  always_ff @(posedge clk) begin
    if (flags_q[StageHistory].valid) begin
      for (int k = 0; k < Centre; k++) begin
        pre_i_q2[k] <= PreWidth'(history_q1[k].i) + PreWidth'(history_q1[FilterTaps-1-k].i);
        pre_q_q2[k] <= PreWidth'(history_q1[k].q) + PreWidth'(history_q1[FilterTaps-1-k].q);
      end
      pre_i_q2[Centre] <= PreWidth'(history_q1[Centre].i);
      pre_q_q2[Centre] <= PreWidth'(history_q1[Centre].q);
    end
  end

  // Stage 3: products, then one adder level a stage
  for (genvar level = 0; level <= TreeLevels; level++) begin : g_tree
    localparam int unsigned Width = TermWidth + level;
    localparam int unsigned Count = Taps >> level;

    logic signed [Width-1:0] sum_i_q[Count];
    logic signed [Width-1:0] sum_q_q[Count];

    if (level == 0) begin : g_product
      logic signed [ProductWidth-1:0] product_i_d3[Count];
      logic signed [ProductWidth-1:0] product_q_d3[Count];

      always_comb begin
        for (int k = 0; k < Count; k++) begin
          product_i_d3[k] = ProductWidth'($signed(pre_i_q2[k])) *
              ProductWidth'($signed(taps_q2[k]));
          product_q_d3[k] = ProductWidth'($signed(pre_q_q2[k])) *
              ProductWidth'($signed(taps_q2[k]));
        end
      end

      // Each product keeps 9 fraction bits, rounded down
      always_ff @(posedge clk) begin
        if (flags_q[StageProduct-1].valid) begin
          for (int k = 0; k < Count; k++) begin
            sum_i_q[k] <= product_i_d3[k][ProductWidth-1:ProductDrop];
            sum_q_q[k] <= product_q_d3[k][ProductWidth-1:ProductDrop];
          end
        end
      end
    end else begin : g_adders
      always_ff @(posedge clk) begin
        if (flags_q[StageProduct+level-1].valid) begin
          for (int k = 0; k < Count; k++) begin
            sum_i_q[k] <= Width'(g_tree[level-1].sum_i_q[2*k]) +
                Width'(g_tree[level-1].sum_i_q[2*k+1]);
            sum_q_q[k] <= Width'(g_tree[level-1].sum_q_q[2*k]) +
                Width'(g_tree[level-1].sum_q_q[2*k+1]);
          end
        end
      end
    end
  end

  // Rounding to whole units of ml, then saturation to 17 bits
  logic signed [   SumWidth-1:0] rounded_i_d;
  logic signed [   SumWidth-1:0] rounded_q_d;
  logic        [    OutDrop-1:0] unused_rounded;
  logic signed [ScaledWidth-1:0] scaled_i_q;
  logic signed [ScaledWidth-1:0] scaled_q_q;
  logic signed [   OutWidth-1:0] out_i_q;
  logic signed [   OutWidth-1:0] out_q_q;

  assign rounded_i_d = g_tree[TreeLevels].sum_i_q[0] + OutRound;
  assign rounded_q_d = g_tree[TreeLevels].sum_q_q[0] + OutRound;
  assign unused_rounded = rounded_i_d[OutDrop-1:0] ^ rounded_q_d[OutDrop-1:0];

  always_ff @(posedge clk) begin
    if (flags_q[StageRound-1].valid) begin
      scaled_i_q <= rounded_i_d[SumWidth-1:OutDrop];
      scaled_q_q <= rounded_q_d[SumWidth-1:OutDrop];
    end
    if (flags_q[StageRound].valid) begin
      if (scaled_i_q > OutMax) begin
        out_i_q <= OutMax[OutWidth-1:0];
      end else if (scaled_i_q < OutMin) begin
        out_i_q <= OutMin[OutWidth-1:0];
      end else begin
        out_i_q <= scaled_i_q[OutWidth-1:0];
      end
      if (scaled_q_q > OutMax) begin
        out_q_q <= OutMax[OutWidth-1:0];
      end else if (scaled_q_q < OutMin) begin
        out_q_q <= OutMin[OutWidth-1:0];
      end else begin
        out_q_q <= scaled_q_q[OutWidth-1:0];
      end
    end
  end

  // Channel components: x, e, the filter output and the centre sample minus it. Outputs of
  // an incomplete span are forced to zero, so history from before the capture never counts.
  logic signed [Channels-1:0][1:0][ComponentWidth-1:0] component_q;
  logic                                                counted_d;

  assign counted_d = flags_q[StageMask-1].counted;

  always_ff @(posedge clk) begin
    if (flags_q[StageMask-1].valid) begin
      component_q[ChannelRef][0] <= ComponentWidth'(x_q[StageMask-1].i);
      component_q[ChannelRef][1] <= ComponentWidth'(x_q[StageMask-1].q);
      component_q[ChannelErr][0] <= ComponentWidth'(e_q[StageMask-1].i);
      component_q[ChannelErr][1] <= ComponentWidth'(e_q[StageMask-1].q);
      component_q[ChannelIn][0] <= counted_d ? ComponentWidth'(out_i_q) : '0;
      component_q[ChannelIn][1] <= counted_d ? ComponentWidth'(out_q_q) : '0;
      component_q[ChannelOut][0] <= counted_d ?
          ComponentWidth'(centre_q[StageMask-1].i) - ComponentWidth'(out_i_q) : '0;
      component_q[ChannelOut][1] <= counted_d ?
          ComponentWidth'(centre_q[StageMask-1].q) - ComponentWidth'(out_q_q) : '0;
    end
  end

  // Per channel: squares, their sum split at bit 24, and the split accumulator
  logic [Channels-1:0][EnergyWidth-1:0] energy_q;
  logic                                 energy_valid_q;

  for (genvar c = 0; c < Channels; c++) begin : g_energy
    logic [              1:0][         SquareWidth-1:0] square_q;
    logic [       LowWidth:0]                           pair_low_q;
    logic [              1:0][SquareWidth-LowWidth-1:0] pair_high_q;
    logic [PairHighWidth-1:0]                           value_high_q;
    logic [     LowWidth-1:0]                           value_low_q;
    logic [     LowWidth-1:0]                           acc_low_q;
    logic                                               acc_carry_q;
    logic [PairHighWidth-1:0]                           acc_add_high_q;
    logic [    HighWidth-1:0]                           acc_high_q;
    logic [    HighWidth-1:0]                           acc_high_d;

    always_ff @(posedge clk) begin
      if (flags_q[StageSquare-1].valid) begin
        for (int m = 0; m < 2; m++) begin
          square_q[m] <= SquareWidth'($signed(component_q[c][m])) *
              SquareWidth'($signed(component_q[c][m]));
        end
      end
      if (flags_q[StageSquare].valid) begin
        pair_low_q <= (LowWidth + 1)'(square_q[0][LowWidth-1:0]) +
            (LowWidth + 1)'(square_q[1][LowWidth-1:0]);
        pair_high_q[0] <= square_q[0][SquareWidth-1:LowWidth];
        pair_high_q[1] <= square_q[1][SquareWidth-1:LowWidth];
      end
      if (flags_q[StageSquare+1].valid) begin
        value_low_q <= pair_low_q[LowWidth-1:0];
        value_high_q <= PairHighWidth'(pair_high_q[0]) + PairHighWidth'(pair_high_q[1]) +
            PairHighWidth'(pair_low_q[LowWidth]);
      end
    end

    // The high half adds the low half's carry one clock later
    assign acc_high_d = (flags_q[StageSquare+3].first ? '0 : acc_high_q) +
        HighWidth'(acc_add_high_q) + HighWidth'(acc_carry_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_low_q <= '0;
        acc_carry_q <= 1'b0;
        acc_add_high_q <= '0;
        acc_high_q <= '0;
      end else begin
        if (flags_q[StageSquare+2].valid) begin
          {acc_carry_q, acc_low_q} <= (LowWidth + 1)'(flags_q[StageSquare+2].first ? '0 :
              acc_low_q) + (LowWidth + 1)'(value_low_q);
          acc_add_high_q <= value_high_q;
        end
        if (flags_q[StageSquare+3].valid) begin
          acc_high_q <= acc_high_d;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (flags_q[StageSquare+3].valid && flags_q[StageSquare+3].last) begin
        energy_q[c] <= {acc_high_d, acc_low_q};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_valid_q <= 1'b0;
    end else begin
      energy_valid_q <= flags_q[StageLast-1].valid && flags_q[StageLast-1].last;
    end
  end

  // Logarithm of each sum: leading zeros by groups, normalization, table and interpolation
  logic [6:0] log_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= '0;
    end else begin
      log_valid_q <= {log_valid_q[5:0], energy_valid_q};
    end
  end

  logic [Channels-1:0] log_zero_q;
  lbg_log2_t [Channels-1:0] log_q;

  for (genvar c = 0; c < Channels; c++) begin : g_log
    logic [EnergyWidth-1:0] value_q;
    logic [LogGroups-1:0][FineWidth-1:0] group_lead_q;
    logic [LogGroups-1:0] group_busy_q;
    logic [5:0] zero_q;
    logic [SkipWidth-1:0] skip_d;
    logic [FineWidth-1:0] fine_d;
    logic [EnergyWidth-1:0] coarse_q;
    logic [SkipWidth-1:0] skip_q;
    logic [FineWidth-1:0] fine_q;
    logic [MantKeep-1:0] mant_q;
    logic [LeadWidth-1:0] exponent_q[4];
    logic [TableWidth-1:0] base_q;
    logic [TableWidth-1:0] base_next_q;
    logic [SlopeWidth-1:0] slope_q;
    logic [InterpWidth-1:0] interp_q;
    logic [SlopeWidth-1:0] step_q;
    logic [InterpSumWidth-1:0] table_sum_q;
    logic [EnergyWidth-1:0] normalized_d;
    logic unused_normalized;

    always_comb begin
      skip_d = SkipWidth'(LogGroups - 1);
      fine_d = group_lead_q[0];
      for (int g = 0; g < LogGroups - 1; g++) begin
        if (group_busy_q[g+1]) begin
          skip_d = SkipWidth'(LogGroups - 2 - g);
          fine_d = group_lead_q[g+1];
        end
      end
    end

    // The leading one and the bits below the interpolation fraction are not needed
    assign normalized_d = coarse_q << fine_q;
    assign unused_normalized = ^{normalized_d[EnergyWidth-1], normalized_d[MantTop-MantKeep:0]};

    always_ff @(posedge clk) begin
      if (energy_valid_q) begin
        value_q <= energy_q[c];
        for (int g = 0; g < LogGroups; g++) begin
          group_lead_q[g] <= group_lead(energy_q[c][g*LogGroupWidth+:LogGroupWidth]);
          group_busy_q[g] <= energy_q[c][g*LogGroupWidth+:LogGroupWidth] != '0;
        end
        zero_q[0] <= energy_q[c] == '0;
      end
      if (log_valid_q[0]) begin
        coarse_q <= value_q << {skip_d, FineWidth'(0)};
        skip_q <= skip_d;
        fine_q <= fine_d;
        zero_q[1] <= zero_q[0];
      end
      if (log_valid_q[1]) begin
        mant_q <= normalized_d[MantTop-:MantKeep];
        exponent_q[0] <= TopBit - {skip_q, fine_q};
        zero_q[2] <= zero_q[1];
      end
      if (log_valid_q[2]) begin
        base_q <= LogBase[mant_q[MantKeep-1-:IndexWidth]];
        slope_q <= LogSlope[mant_q[MantKeep-1-:IndexWidth]];
        interp_q <= mant_q[InterpWidth-1:0];
        exponent_q[1] <= exponent_q[0];
        zero_q[3] <= zero_q[2];
      end
      if (log_valid_q[3]) begin
        step_q <= SlopeWidth'(((SlopeWidth + InterpWidth)'(slope_q) *
            (SlopeWidth + InterpWidth)'(interp_q)) >> InterpWidth);
        base_next_q <= base_q;
        exponent_q[2] <= exponent_q[1];
        zero_q[4] <= zero_q[3];
      end
      if (log_valid_q[4]) begin
        table_sum_q <= InterpSumWidth'(base_next_q) + InterpSumWidth'(step_q) + TableRound;
        exponent_q[3] <= exponent_q[2];
        zero_q[5] <= zero_q[4];
      end
      if (log_valid_q[5]) begin
        log_q[c] <= {2'b00, exponent_q[3], LogFrac'(0)} + LogWidth'(table_sum_q >> TableDrop);
        log_zero_q[c] <= zero_q[5];
      end
    end
  end

  // Figures, with the codes for a zero numerator or denominator
  function automatic lbg_log2_t ratio(input lbg_log2_t numerator, input logic numerator_zero,
                                      input lbg_log2_t denominator, input logic denominator_zero);
    if (denominator_zero) begin
      ratio = LogNoReference;
    end else if (numerator_zero) begin
      ratio = LogZero;
    end else begin
      ratio = numerator - denominator;
    end
  endfunction

  logic         done_q;
  lbg_quality_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= 1'b0;
      result_q <= '0;
    end else begin
      done_q <= log_valid_q[6];
      if (log_valid_q[6]) begin
        result_q.nmse <= ratio(
            log_q[ChannelErr], log_zero_q[ChannelErr], log_q[ChannelRef], log_zero_q[ChannelRef]
        );
        result_q.acp <= ratio(
            log_q[ChannelOut], log_zero_q[ChannelOut], log_q[ChannelIn], log_zero_q[ChannelIn]
        );
        result_q.ref_energy <= log_zero_q[ChannelRef] ? LogZero : log_q[ChannelRef];
      end
    end
  end

  assign quality_adapt_done   = done_q;
  assign quality_adapt_result = result_q;

endmodule
