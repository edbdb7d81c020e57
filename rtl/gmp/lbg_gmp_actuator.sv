// GMP actuator: eight LUT branches on a shared tap line, summed, rounded and saturated
//
// Each lane's x and magnitude enter a tap line that keeps the last seven samples and moves only
// on valid beats, and every branch picks its x[n-d] and m[n-e] there with the delays active at
// that clock. The branches read their working LUTs exactly ActLutReadDelay clocks after the beat
// arrived, in the half its lane select names, and return products split at the rounding point.
// We add them in a tree, one level per stage, then round, saturate or bypass.
module lbg_gmp_actuator
  import lbg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic chain_act_clear,

    input logic               cfr_act_valid,
    input lbg_pkg::lbg_beat_t cfr_act_data,

    input lbg_pkg::lbg_beat_sel_t  switcher_act_sel,
    input lbg_pkg::lbg_lut_write_t switcher_act_lut_write,

    input logic [lbg_pkg::NumBranches-1:0][lbg_pkg::BranchDelayWidth-1:0] regs_act_x_delay,
    input logic [lbg_pkg::NumBranches-1:0][lbg_pkg::BranchDelayWidth-1:0] regs_act_mag_delay,
    input logic                                                           regs_act_bypass,

    output logic                           act_blank_valid,
    output lbg_pkg::lbg_beat_t             act_blank_data,
    output logic               [Lanes-1:0] act_blank_blank,
    output logic               [      1:0] act_chain_sat_count
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned MaxDelay = (1 << BranchDelayWidth) - 1;
  localparam int unsigned WindowLength = Lanes + MaxDelay;

  // Stages, in clocks after the beat's cfr_act_valid
  localparam int unsigned SelStage = SwitchLead;
  localparam int unsigned TapStage = ActLutReadDelay - 1;
  localparam int unsigned ReadStage = ActLutReadDelay;
  localparam int unsigned BranchLatency = 6;
  localparam int unsigned TreeLevels = $clog2(NumBranches);
  localparam int unsigned TreeStage = ReadStage + BranchLatency;
  localparam int unsigned RootStage = TreeStage + TreeLevels;
  localparam int unsigned SatStage = RootStage + 2;
  localparam int unsigned OutStage = SatStage + 1;

  // Widths of the split sums
  localparam int unsigned RoundShift = 14;
  localparam int unsigned GainWidth = SampleWidth + 2;
  localparam int unsigned ProductWidth = SampleWidth + GainWidth;
  localparam int unsigned BranchHighWidth = ProductWidth - RoundShift + 1;
  localparam int unsigned BranchLowWidth = RoundShift + 1;
  localparam int unsigned SumHighWidth = BranchHighWidth + TreeLevels;
  localparam int unsigned SumLowWidth = BranchLowWidth + TreeLevels;
  localparam int unsigned RoundLowWidth = SumLowWidth + 1;
  localparam int unsigned CarryWidth = RoundLowWidth - RoundShift;
  localparam int unsigned RoundedWidth = SumHighWidth + 1;
  localparam logic [RoundLowWidth-1:0] RoundBias = RoundLowWidth'(1 << (RoundShift - 1));
  localparam logic signed [RoundedWidth-1:0] SampleMax = RoundedWidth'((1 << (SampleWidth - 1)) - 1);
  localparam logic signed [RoundedWidth-1:0] SampleMin = -RoundedWidth'(1 << (SampleWidth - 1));
  localparam int unsigned CountWidth = 2;

  typedef struct packed {
    logic signed [SumHighWidth-1:0] i_high;
    logic [SumLowWidth-1:0]         i_low;
    logic signed [SumHighWidth-1:0] q_high;
    logic [SumLowWidth-1:0]         q_low;
  } partial_t;

  typedef struct packed {
    logic signed [SumHighWidth-1:0] i_high;
    logic [CarryWidth-1:0]          i_carry;
    logic signed [SumHighWidth-1:0] q_high;
    logic [CarryWidth-1:0]          q_carry;
  } carry_t;

  typedef struct packed {
    logic signed [RoundedWidth-1:0] i;
    logic signed [RoundedWidth-1:0] q;
  } rounded_t;

  logic [OutStage-1:1] stage_valid_q;

  lbg_beat_t [TapStage:1] x_line_q;
  logic [Lanes-1:0][MagWidth-1:0] mag_s20;
  logic [TapStage:MagLatency+1][Lanes-1:0][MagWidth-1:0] mag_line_q;
  lbg_beat_sel_t [TapStage:SelStage+1] sel_line_q;

  lbg_iq_t [WindowLength-1:0] x_window;
  logic [WindowLength-1:0][MagWidth-1:0] mag_window;
  lbg_iq_t [MaxDelay-1:0] x_history_q;
  logic [MaxDelay-1:0][MagWidth-1:0] mag_history_q;

  lbg_iq_t [Lanes-1:0][MaxDelay:0] x_lane_window;
  logic [Lanes-1:0][MaxDelay:0][MagWidth-1:0] mag_lane_window;
  lbg_beat_t [NumBranches-1:0] tap_x_s24;
  logic [NumBranches-1:0][Lanes-1:0][MagWidth-1:0] tap_mag_s24;
  logic [NumBranches-1:0][NumHalves-1:0][Lanes-1:0] read_en_s24;
  logic [SatStage:ReadStage] bypass_line_q;
  logic [SatStage:ReadStage][Lanes-1:0] blank_line_q;
  lbg_beat_t [SatStage:ReadStage+1] bypass_x_line_q;

  logic [NumBranches-1:0][NumHalves-1:0] write_en_q;
  logic [NumBranches-1:0][LutIndexWidth-1:0] write_entry_q;
  lbg_lut_word_t [NumBranches-1:0] write_word_q;

  logic [NumBranches-1:0][Lanes-1:0][BranchHighWidth-1:0] branch_i_high_s30;
  logic [NumBranches-1:0][Lanes-1:0][BranchLowWidth-1:0] branch_i_low_s30;
  logic [NumBranches-1:0][Lanes-1:0][BranchHighWidth-1:0] branch_q_high_s30;
  logic [NumBranches-1:0][Lanes-1:0][BranchLowWidth-1:0] branch_q_low_s30;

  partial_t [NumBranches-1:0][Lanes-1:0] leaf_s30;
  partial_t tree_q[1:NumBranches-1][Lanes];
  carry_t [Lanes-1:0] carry_s34;
  rounded_t [Lanes-1:0] rounded_s35;
  lbg_beat_t sat_data_s35;
  logic [Lanes-1:0] sat_flag_s35;
  logic [CountWidth-1:0] sat_count_s35;

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (chain_act_clear) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[OutStage-2:1], cfr_act_valid};
    end
  end

  // Magnitude, one unit per lane
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_magnitude
    lbg_magnitude u_magnitude (
        .clk    (clk),
        .rst_n  (rst_n),
        .advance(1'b1),
        .in_data(cfr_act_data[lane]),
        .out_mag(mag_s20[lane])
    );
  end

  // x, magnitude and selects up to the tap stage
  always_ff @(posedge clk) begin
    x_line_q[1] <= cfr_act_data;
    for (int stage = 2; stage <= TapStage; stage++) begin
      x_line_q[stage] <= x_line_q[stage-1];
    end

    mag_line_q[MagLatency+1] <= mag_s20;
    for (int stage = MagLatency + 2; stage <= TapStage; stage++) begin
      mag_line_q[stage] <= mag_line_q[stage-1];
    end

    sel_line_q[SelStage+1] <= switcher_act_sel;
    for (int stage = SelStage + 2; stage <= TapStage; stage++) begin
      sel_line_q[stage] <= sel_line_q[stage-1];
    end
  end

  // Tap window, newest sample first
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      x_window[k]   = x_line_q[TapStage][Lanes-1-k];
      mag_window[k] = mag_line_q[TapStage][Lanes-1-k];
    end
    for (int k = 0; k < MaxDelay; k++) begin
      x_window[Lanes+k]   = x_history_q[k];
      mag_window[Lanes+k] = mag_history_q[k];
    end
  end

  // Tap line history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_history_q   <= '0;
      mag_history_q <= '0;
    end else if (chain_act_clear) begin
      x_history_q   <= '0;
      mag_history_q <= '0;
    end else if (stage_valid_q[TapStage]) begin
      x_history_q   <= x_window[MaxDelay-1:0];
      mag_history_q <= mag_window[MaxDelay-1:0];
    end
  end

  // Branch taps with the delays of this clock
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int delay = 0; delay <= MaxDelay; delay++) begin
        x_lane_window[lane][delay]   = x_window[Lanes-1-lane+delay];
        mag_lane_window[lane][delay] = mag_window[Lanes-1-lane+delay];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int branch = 0; branch < NumBranches; branch++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        tap_x_s24[branch][lane]   <= x_lane_window[lane][regs_act_x_delay[branch]];
        tap_mag_s24[branch][lane] <= mag_lane_window[lane][regs_act_mag_delay[branch]];
      end
    end
  end

  // Read enables, one copy per branch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_en_s24 <= '0;
    end else begin
      for (int branch = 0; branch < NumBranches; branch++) begin
        for (int half = 0; half < NumHalves; half++) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            read_en_s24[branch][half][lane] <= stage_valid_q[TapStage] && !chain_act_clear
                && !sel_line_q[TapStage][lane].blank && (sel_line_q[TapStage][lane].half == 1'(half));
          end
        end
      end
    end
  end

  // Bypass and blank to the saturation stage
  always_ff @(posedge clk) begin
    bypass_line_q[ReadStage] <= regs_act_bypass;
    for (int lane = 0; lane < Lanes; lane++) begin
      blank_line_q[ReadStage][lane] <= sel_line_q[TapStage][lane].blank;
    end
    bypass_x_line_q[ReadStage+1] <= tap_x_s24[0];
    for (int stage = ReadStage + 1; stage <= SatStage; stage++) begin
      bypass_line_q[stage] <= bypass_line_q[stage-1];
      blank_line_q[stage]  <= blank_line_q[stage-1];
    end
    for (int stage = ReadStage + 2; stage <= SatStage; stage++) begin
      bypass_x_line_q[stage] <= bypass_x_line_q[stage-1];
    end
  end

  // Working-LUT write, one register copy per branch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_en_q <= '0;
    end else begin
      for (int branch = 0; branch < NumBranches; branch++) begin
        for (int half = 0; half < NumHalves; half++) begin
          write_en_q[branch][half] <= switcher_act_lut_write.valid
              && (switcher_act_lut_write.half == 1'(half));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int branch = 0; branch < NumBranches; branch++) begin
      write_entry_q[branch] <= switcher_act_lut_write.entry;
      write_word_q[branch]  <= switcher_act_lut_write.data[branch];
    end
  end

  // Branches
  for (genvar branch = 0; branch < NumBranches; branch++) begin : g_branch
    lbg_gmp_branch u_branch (
        .clk                   (clk),
        .act_branch_write_en   (write_en_q[branch]),
        .act_branch_write_entry(write_entry_q[branch]),
        .act_branch_write_word (write_word_q[branch]),
        .act_branch_read_en_s24(read_en_s24[branch]),
        .act_branch_mag_s24    (tap_mag_s24[branch]),
        .act_branch_x_s24      (tap_x_s24[branch]),
        .branch_act_i_high_s30 (branch_i_high_s30[branch]),
        .branch_act_i_low_s30  (branch_i_low_s30[branch]),
        .branch_act_q_high_s30 (branch_q_high_s30[branch]),
        .branch_act_q_low_s30  (branch_q_low_s30[branch])
    );
  end

  // Tree leaves
  always_comb begin
    for (int branch = 0; branch < NumBranches; branch++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        leaf_s30[branch][lane].i_high = SumHighWidth'($signed(branch_i_high_s30[branch][lane]));
        leaf_s30[branch][lane].i_low  = SumLowWidth'(branch_i_low_s30[branch][lane]);
        leaf_s30[branch][lane].q_high = SumHighWidth'($signed(branch_q_high_s30[branch][lane]));
        leaf_s30[branch][lane].q_low  = SumLowWidth'(branch_q_low_s30[branch][lane]);
      end
    end
  end

  // Adder tree, heap order with node 1 as the root
  for (genvar node = 1; node < NumBranches; node++) begin : g_node
    partial_t [Lanes-1:0] left;
    partial_t [Lanes-1:0] right;

    if (2 * node >= NumBranches) begin : g_leaf
      assign left  = leaf_s30[2*node-NumBranches];
      assign right = leaf_s30[2*node+1-NumBranches];
    end else begin : g_inner
      always_comb begin
        for (int lane = 0; lane < Lanes; lane++) begin
          left[lane]  = tree_q[2*node][lane];
          right[lane] = tree_q[2*node+1][lane];
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        tree_q[node][lane].i_high <= left[lane].i_high + right[lane].i_high;
        tree_q[node][lane].i_low  <= left[lane].i_low + right[lane].i_low;
        tree_q[node][lane].q_high <= left[lane].q_high + right[lane].q_high;
        tree_q[node][lane].q_low  <= left[lane].q_low + right[lane].q_low;
      end
    end
  end

  // Round, low part first
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      carry_s34[lane].i_high <= tree_q[1][lane].i_high;
      carry_s34[lane].i_carry <=
          CarryWidth'((RoundLowWidth'(tree_q[1][lane].i_low) + RoundBias) >> RoundShift);
      carry_s34[lane].q_high <= tree_q[1][lane].q_high;
      carry_s34[lane].q_carry <=
          CarryWidth'((RoundLowWidth'(tree_q[1][lane].q_low) + RoundBias) >> RoundShift);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      rounded_s35[lane].i <= RoundedWidth'(carry_s34[lane].i_high) + RoundedWidth'($signed(
          {1'b0, carry_s34[lane].i_carry}
      ));
      rounded_s35[lane].q <= RoundedWidth'(carry_s34[lane].q_high) + RoundedWidth'($signed(
          {1'b0, carry_s34[lane].q_carry}
      ));
    end
  end

  // Saturate
  always_comb begin
    sat_count_s35 = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic sat_i;
      logic sat_q;

      sat_i = (rounded_s35[lane].i > SampleMax) || (rounded_s35[lane].i < SampleMin);
      sat_q = (rounded_s35[lane].q > SampleMax) || (rounded_s35[lane].q < SampleMin);

      if (sat_i) begin
        sat_data_s35[lane].i = rounded_s35[lane].i[RoundedWidth-1] ? SampleMin[SampleWidth-1:0]
            : SampleMax[SampleWidth-1:0];
      end else begin
        sat_data_s35[lane].i = rounded_s35[lane].i[SampleWidth-1:0];
      end

      if (sat_q) begin
        sat_data_s35[lane].q = rounded_s35[lane].q[RoundedWidth-1] ? SampleMin[SampleWidth-1:0]
            : SampleMax[SampleWidth-1:0];
      end else begin
        sat_data_s35[lane].q = rounded_s35[lane].q[SampleWidth-1:0];
      end

      sat_flag_s35[lane] = stage_valid_q[SatStage] && !blank_line_q[SatStage][lane]
          && !bypass_line_q[SatStage] && (sat_i || sat_q);
      sat_count_s35 = sat_count_s35 + CountWidth'(sat_flag_s35[lane]);
    end
  end

  // Output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_blank_valid     <= 1'b0;
      act_blank_blank     <= '0;
      act_chain_sat_count <= '0;
    end else if (chain_act_clear) begin
      act_blank_valid     <= 1'b0;
      act_blank_blank     <= '0;
      act_chain_sat_count <= '0;
    end else begin
      act_blank_valid     <= stage_valid_q[SatStage];
      act_blank_blank     <= blank_line_q[SatStage];
      act_chain_sat_count <= sat_count_s35;
    end
  end

  always_ff @(posedge clk) begin
    act_blank_data <= bypass_line_q[SatStage] ? bypass_x_line_q[SatStage] : sat_data_s35;
  end

endmodule
