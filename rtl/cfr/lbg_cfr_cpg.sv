// Cancellation-pulse generator with its own copy of the pulse.
// An allocation loads the amplitude and a start tap of zero or below, and every valid beat
// then walks Lanes taps until tap 126 has gone out. The pulse RAM holds two taps per word, so
// in the large build an odd start takes its first tap from the high half of the word read on
// the beat before. The complex product is rounded to the contribution CpgLatency clocks
// after the walk.
module lbg_cfr_cpg
  import lbg_pkg::*;
#(
    localparam int unsigned TapWidth = 9,
    localparam int unsigned PulseWords = 64,
    localparam int unsigned PulseWordWidth = 2 * IqWidth,
    localparam int unsigned PulseAddrWidth = $clog2(PulseWords),
    localparam int unsigned ContribWidth = SampleWidth + 2
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               stage_cpg_clear,
    input  logic                                               stage_cpg_valid_q29,
    input  logic                                               stage_cpg_enable_q29,
    input  logic                                               stage_cpg_grant_q29,
    input  lbg_iq_t                                            stage_cpg_amplitude_q29,
    input  logic signed [      TapWidth-1:0]                   stage_cpg_start_q29,
    output logic                                               cpg_stage_free_q29,
    output logic                                               cpg_stage_busy_q29,
    input  logic                                               cfr_cpg_pulse_write_en,
    input  logic        [PulseAddrWidth-1:0]                   cfr_cpg_pulse_write_addr,
    input  logic        [PulseWordWidth-1:0]                   cfr_cpg_pulse_write_data,
    input  logic                                               cfr_cpg_pulse_read_en,
    input  logic        [PulseAddrWidth-1:0]                   cfr_cpg_pulse_read_addr,
    output logic        [PulseWordWidth-1:0]                   cpg_cfr_pulse_read_data,
    output logic        [         Lanes-1:0][ContribWidth-1:0] cpg_stage_contrib_i_q35,
    output logic        [         Lanes-1:0][ContribWidth-1:0] cpg_stage_contrib_q_q35
);

  localparam int signed LastTap = PulseTaps - 1;
  localparam int unsigned ProductWidth = 2 * SampleWidth;
  localparam int unsigned RoundShift = 15;
  localparam int unsigned LowWidth = RoundShift + 1;
  localparam int unsigned Depth = 5;
  localparam logic signed [TapWidth-1:0] TapStep = TapWidth'(Lanes);

  // Walker
  logic                       busy_q;
  logic signed [TapWidth-1:0] tap_q;
  lbg_iq_t                    amplitude_q;
  logic signed [TapWidth-1:0] tap_next;
  logic                       last_beat;

  assign tap_next  = tap_q + TapStep;
  assign last_beat = tap_next > TapWidth'(LastTap);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      tap_q  <= '0;
    end else if (stage_cpg_clear) begin
      busy_q <= 1'b0;
      tap_q  <= '0;
    end else if (stage_cpg_valid_q29) begin
      if (!stage_cpg_enable_q29) begin
        busy_q <= 1'b0;
      end else if (stage_cpg_grant_q29) begin
        busy_q <= 1'b1;
        tap_q  <= stage_cpg_start_q29;
      end else if (busy_q) begin
        busy_q <= !last_beat;
        tap_q  <= tap_next;
      end
    end
  end

  // The amplitude is reset because a CPG that never took a peak still multiplies its zero
  // pulse by it, and 0 * X would put X on every output beat of a 4-state simulation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amplitude_q <= '0;
    end else if (stage_cpg_valid_q29 && stage_cpg_grant_q29) begin
      amplitude_q <= stage_cpg_amplitude_q29;
    end
  end

  assign cpg_stage_busy_q29 = busy_q;
  assign cpg_stage_free_q29 = !busy_q || last_beat;

  // Word read on this beat and the taps that are in range
  logic                       walk_active;
  logic signed [TapWidth-1:0] walk_word;
  logic                       walk_read;
  logic        [   Lanes-1:0] walk_in_range;
  logic signed [TapWidth-1:0] lane_tap      [Lanes];

  assign walk_active = stage_cpg_valid_q29 && stage_cpg_enable_q29 && busy_q;

  if (Lanes > 1) begin : g_word_pair
    assign walk_word = (tap_q + TapWidth'(1)) >>> 1;
  end else begin : g_word_single
    assign walk_word = tap_q >>> 1;
  end

  assign walk_read = walk_active && (walk_word >= 0);

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_tap[l] = tap_q + TapWidth'(l);
      walk_in_range[l] = walk_active && (lane_tap[l] >= 0) && (lane_tap[l] <= TapWidth'(LastTap));
    end
  end

  // Pulse copy, the window reads it only while no beat walks
  logic                      ram_read_en;
  logic [PulseAddrWidth-1:0] ram_read_addr;
  logic [PulseWordWidth-1:0] ram_read_data;

  assign ram_read_en = walk_read || cfr_cpg_pulse_read_en;
  assign ram_read_addr = cfr_cpg_pulse_read_en ? cfr_cpg_pulse_read_addr :
      walk_word[PulseAddrWidth-1:0];

  lbg_ram_1r1w #(
      .Depth(PulseWords),
      .Width(PulseWordWidth)
  ) u_pulse (
      .clk       (clk),
      .write_en  (cfr_cpg_pulse_write_en),
      .write_addr(cfr_cpg_pulse_write_addr),
      .write_data(cfr_cpg_pulse_write_data),
      .read_en   (ram_read_en),
      .read_addr (ram_read_addr),
      .read_data (ram_read_data)
  );

  assign cpg_cfr_pulse_read_data = ram_read_data;

  // Beat pipeline
  logic [Depth-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (stage_cpg_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-2:0], stage_cpg_valid_q29};
    end
  end

  logic    [Lanes-1:0] in_range_q30;
  logic                odd_q30;
  lbg_iq_t             amplitude_q30;

  always_ff @(posedge clk) begin
    if (stage_cpg_valid_q29) begin
      in_range_q30  <= walk_in_range;
      odd_q30       <= tap_q[0];
      amplitude_q30 <= amplitude_q;
    end
  end

  // Register the RAM word
  lbg_iq_t [      1:0] word_q31;
  logic    [Lanes-1:0] in_range_q31;
  logic                odd_q31;
  lbg_iq_t             amplitude_q31;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      word_q31      <= ram_read_data;
      in_range_q31  <= in_range_q30;
      odd_q31       <= odd_q30;
      amplitude_q31 <= amplitude_q30;
    end
  end

  // Tap select into the multiplier inputs
  lbg_iq_t [Lanes-1:0] lane_pulse;

  if (Lanes > 1) begin : g_select_pair

    // An odd walk takes lane 0 from the high tap of the word of the beat before
    lbg_iq_t previous_q31;

    always_ff @(posedge clk) begin
      if (valid_q[0]) begin
        previous_q31 <= word_q31[1];
      end
    end

    always_comb begin
      for (int l = 0; l < Lanes; l++) begin
        if (!in_range_q31[l]) begin
          lane_pulse[l] = '0;
        end else if (odd_q31) begin
          lane_pulse[l] = (l == 0) ? previous_q31 : word_q31[0];
        end else begin
          lane_pulse[l] = word_q31[l];
        end
      end
    end

  end else begin : g_select_single

    always_comb begin
      if (!in_range_q31[0]) begin
        lane_pulse[0] = '0;
      end else begin
        lane_pulse[0] = odd_q31 ? word_q31[1] : word_q31[0];
      end
    end

  end

  lbg_iq_t [Lanes-1:0] pulse_q32;
  lbg_iq_t             amplitude_q32;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      pulse_q32     <= lane_pulse;
      amplitude_q32 <= amplitude_q31;
    end
  end

  // Partial products
  logic signed [Lanes-1:0][ProductWidth-1:0] product_ii_q33;
  logic signed [Lanes-1:0][ProductWidth-1:0] product_qq_q33;
  logic signed [Lanes-1:0][ProductWidth-1:0] product_iq_q33;
  logic signed [Lanes-1:0][ProductWidth-1:0] product_qi_q33;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int l = 0; l < Lanes; l++) begin
        product_ii_q33[l] <= amplitude_q32.i * pulse_q32[l].i;
        product_qq_q33[l] <= amplitude_q32.q * pulse_q32[l].q;
        product_iq_q33[l] <= amplitude_q32.i * pulse_q32[l].q;
        product_qi_q33[l] <= amplitude_q32.q * pulse_q32[l].i;
      end
    end
  end

  // Complex sum, split at the rounding point
  // The subtracted product enters inverted in both parts, and its +1 is the carry into the
  // low part. The low carry joins the high part in the rounding stage, which keeps every add
  // within 18 bits.
  logic [Lanes-1:0][ContribWidth-1:0] sum_i_high_q34;
  logic [Lanes-1:0][    LowWidth-1:0] sum_i_low_q34;
  logic [Lanes-1:0][ContribWidth-1:0] sum_q_high_q34;
  logic [Lanes-1:0][    LowWidth-1:0] sum_q_low_q34;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int l = 0; l < Lanes; l++) begin
        sum_i_high_q34[l] <= ContribWidth'($signed(
            product_ii_q33[l][ProductWidth-1:RoundShift]
        )) + ContribWidth'($signed(
            ~product_qq_q33[l][ProductWidth-1:RoundShift]
        ));
        sum_i_low_q34[l] <= LowWidth'(product_ii_q33[l][RoundShift-1:0])
            + {1'b0, ~product_qq_q33[l][RoundShift-1:0]} + LowWidth'(1);
        sum_q_high_q34[l] <= ContribWidth'($signed(
            product_iq_q33[l][ProductWidth-1:RoundShift]
        )) + ContribWidth'($signed(
            product_qi_q33[l][ProductWidth-1:RoundShift]
        ));
        sum_q_low_q34[l] <= LowWidth'(product_iq_q33[l][RoundShift-1:0])
            + LowWidth'(product_qi_q33[l][RoundShift-1:0]);
      end
    end
  end

  // Low carry and round by 2^15
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int l = 0; l < Lanes; l++) begin
        cpg_stage_contrib_i_q35[l] <= sum_i_high_q34[l]
            + ContribWidth'(sum_i_low_q34[l][LowWidth-1])
            + ContribWidth'(sum_i_low_q34[l][RoundShift-1]);
        cpg_stage_contrib_q_q35[l] <= sum_q_high_q34[l]
            + ContribWidth'(sum_q_low_q34[l][LowWidth-1])
            + ContribWidth'(sum_q_low_q34[l][RoundShift-1]);
      end
    end
  end

endmodule
