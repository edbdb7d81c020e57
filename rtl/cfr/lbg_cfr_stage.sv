// One peak-cancellation stage: a sample delay line, the peak detector, eight CPGs and the sum
// that is subtracted from the delayed samples.
// Every register either belongs to a beat pipeline that is enabled by the valid of its own
// offset, or is history that shifts once per beat, so the output depends on the beats only.
// A taken peak goes to the lowest free CPG on the clock its beat reaches offset 29, and the
// CPGs walk their pulses on the same beats that carry the delayed samples to the output.
module lbg_cfr_stage
  import lbg_pkg::*;
#(
    localparam int unsigned PulseWords = 64,
    localparam int unsigned PulseWordWidth = 2 * IqWidth,
    localparam int unsigned PulseAddrWidth = $clog2(PulseWords),
    localparam int unsigned DropWidth = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           cfr_stage_clear,
    input  logic                           cfr_stage_release,
    input  logic                           cfr_stage_valid,
    input  lbg_beat_t                      cfr_stage_data,
    input  logic                           cfr_stage_enable,
    input  logic      [   SampleWidth-1:0] cfr_stage_threshold,
    output logic                           stage_cfr_valid,
    output lbg_beat_t                      stage_cfr_data,
    output logic      [     DropWidth-1:0] stage_cfr_drop_count,
    input  logic                           cfr_stage_pulse_write_en,
    input  logic      [PulseAddrWidth-1:0] cfr_stage_pulse_write_addr,
    input  logic      [PulseWordWidth-1:0] cfr_stage_pulse_write_data,
    input  logic                           cfr_stage_pulse_read_en,
    input  logic      [PulseAddrWidth-1:0] cfr_stage_pulse_read_addr,
    output logic      [PulseWordWidth-1:0] stage_cfr_pulse_read_data
);

  localparam int unsigned Cpgs = CpgsPerStage;
  localparam int unsigned PulseCentre = PulseTaps / 2;
  localparam int unsigned TestBeats = 2 / Lanes + 1;
  localparam int unsigned StageDelay = PulseCentre + Lanes * (TestBeats + 1);
  localparam int unsigned LineSamples = StageDelay + Lanes;
  localparam int unsigned WindowSamples = Lanes + 3;
  localparam int unsigned AllocOffset = 29;
  localparam int unsigned ContribOffset = AllocOffset + 6;
  localparam int unsigned SumOffset = ContribOffset + 3;
  localparam int unsigned StageLatency = SumOffset + 1;
  localparam int unsigned TapWidth = 9;
  localparam int unsigned ContribWidth = SampleWidth + 2;
  localparam int unsigned PairWidth = ContribWidth + 1;
  localparam int unsigned QuadWidth = ContribWidth + 2;
  localparam int unsigned TotalWidth = ContribWidth + 3;
  localparam int unsigned OutWidth = TotalWidth + 1;
  localparam int signed SampleMax = 32767;
  localparam int signed SampleMin = -32768;

  if (Cpgs != 8) begin : g_tree_check
    $error("lbg_cfr_stage sums exactly eight CPGs");
  end

  function automatic logic signed [SampleWidth-1:0] clamp_output(
      input logic signed [OutWidth-1:0] value);
    if (value > OutWidth'(SampleMax)) begin
      clamp_output = SampleWidth'(SampleMax);
    end else if (value < OutWidth'(SampleMin)) begin
      clamp_output = SampleWidth'(SampleMin);
    end else begin
      clamp_output = value[SampleWidth-1:0];
    end
  endfunction

  // Beat valid by clock offset
  logic [StageLatency:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (cfr_stage_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[StageLatency-1:1], cfr_stage_valid};
    end
  end

  // Sample line, newest first, zero history after a clear
  lbg_iq_t [LineSamples-1:0] line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else if (cfr_stage_clear) begin
      line_q <= '0;
    end else if (cfr_stage_valid) begin
      for (int n = LineSamples - 1; n >= Lanes; n--) begin
        line_q[n] <= line_q[n-Lanes];
      end
      for (int l = 0; l < Lanes; l++) begin
        line_q[Lanes-1-l] <= cfr_stage_data[l];
      end
    end
  end

  // Configuration taken with the beat
  logic                   enable_q1;
  logic [SampleWidth-1:0] threshold_q1;

  always_ff @(posedge clk) begin
    if (cfr_stage_valid) begin
      enable_q1    <= cfr_stage_enable;
      threshold_q1 <= cfr_stage_threshold;
    end
  end

  // Delayed samples, lane l of beat k is x[Lanes*k + l - StageDelay]
  lbg_beat_t delayed_tap;
  lbg_beat_t delayed_q   [2:SumOffset];
  logic      enable_q    [2:SumOffset];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      delayed_tap[l] = line_q[StageDelay+Lanes-1-l];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      delayed_q[2] <= delayed_tap;
      enable_q[2]  <= enable_q1;
    end
    for (int d = 3; d <= SumOffset; d++) begin
      if (valid_q[d-1]) begin
        delayed_q[d] <= delayed_q[d-1];
        enable_q[d]  <= enable_q[d-1];
      end
    end
  end

  // Peak detector
  logic                        detect_valid_q29;
  logic                        detect_enable_q29;
  logic                        detect_peak_q29;
  lbg_iq_t                     detect_amplitude_q29;
  logic signed [ TapWidth-1:0] detect_start_q29;
  logic        [DropWidth-1:0] detect_dropped_q29;

  lbg_cfr_detect u_detect (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .stage_detect_clear        (cfr_stage_clear),
      .stage_detect_valid_q1     (valid_q[1]),
      .stage_detect_window_q1    (line_q[WindowSamples-1:0]),
      .stage_detect_enable_q1    (enable_q1),
      .stage_detect_threshold_q1 (threshold_q1),
      .detect_stage_valid_q29    (detect_valid_q29),
      .detect_stage_enable_q29   (detect_enable_q29),
      .detect_stage_peak_q29     (detect_peak_q29),
      .detect_stage_amplitude_q29(detect_amplitude_q29),
      .detect_stage_start_q29    (detect_start_q29),
      .detect_stage_dropped_q29  (detect_dropped_q29)
  );

  // Allocation to the lowest free CPG
  logic [Cpgs-1:0] cpg_free;
  logic [Cpgs-1:0] cpg_busy;
  logic [Cpgs-1:0] grant;
  logic            request;
  logic            no_free;

  assign request = detect_valid_q29 && detect_enable_q29 && detect_peak_q29;
  assign no_free = (cpg_free == '0);

  always_comb begin
    grant = '0;
    for (int i = Cpgs - 1; i >= 0; i--) begin
      if (cpg_free[i]) begin
        grant = '0;
        grant[i] = request;
      end
    end
  end

  logic [DropWidth-1:0] drop_count_q30;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count_q30 <= '0;
    end else if (cfr_stage_clear || !detect_valid_q29) begin
      drop_count_q30 <= '0;
    end else begin
      drop_count_q30 <= detect_dropped_q29 + DropWidth'(request && no_free);
    end
  end

  assign stage_cfr_drop_count = drop_count_q30;

  // Cancellation-pulse generators
  logic [Cpgs-1:0][Lanes-1:0][ContribWidth-1:0] contrib_i_q35;
  logic [Cpgs-1:0][Lanes-1:0][ContribWidth-1:0] contrib_q_q35;
  logic [Cpgs-1:0][PulseWordWidth-1:0] pulse_read_data;
  logic unused_pulse_read_data;
  logic unused_cpg_busy;

  for (genvar i = 0; i < Cpgs; i++) begin : g_cpg
    lbg_cfr_cpg u_cpg (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .stage_cpg_clear         (cfr_stage_clear || cfr_stage_release),
        .stage_cpg_valid_q29     (detect_valid_q29),
        .stage_cpg_enable_q29    (detect_enable_q29),
        .stage_cpg_grant_q29     (grant[i]),
        .stage_cpg_amplitude_q29 (detect_amplitude_q29),
        .stage_cpg_start_q29     (detect_start_q29),
        .cpg_stage_free_q29      (cpg_free[i]),
        .cpg_stage_busy_q29      (cpg_busy[i]),
        .cfr_cpg_pulse_write_en  (cfr_stage_pulse_write_en),
        .cfr_cpg_pulse_write_addr(cfr_stage_pulse_write_addr),
        .cfr_cpg_pulse_write_data(cfr_stage_pulse_write_data),
        .cfr_cpg_pulse_read_en   ((i == 0) && cfr_stage_pulse_read_en),
        .cfr_cpg_pulse_read_addr (cfr_stage_pulse_read_addr),
        .cpg_cfr_pulse_read_data (pulse_read_data[i]),
        .cpg_stage_contrib_i_q35 (contrib_i_q35[i]),
        .cpg_stage_contrib_q_q35 (contrib_q_q35[i])
    );
  end

  // The window reads copy 0, and busy is seen only by the checker
  assign stage_cfr_pulse_read_data = pulse_read_data[0];
  assign unused_pulse_read_data = ^pulse_read_data[Cpgs-1:1];
  assign unused_cpg_busy = ^cpg_busy;

  // Contribution sum, one tree level per clock
  logic signed [Lanes-1:0][Cpgs/2-1:0][PairWidth-1:0] pair_i_q36;
  logic signed [Lanes-1:0][Cpgs/2-1:0][PairWidth-1:0] pair_q_q36;
  logic signed [Lanes-1:0][Cpgs/4-1:0][QuadWidth-1:0] quad_i_q37;
  logic signed [Lanes-1:0][Cpgs/4-1:0][QuadWidth-1:0] quad_q_q37;
  logic signed [Lanes-1:0][TotalWidth-1:0] total_i_q38;
  logic signed [Lanes-1:0][TotalWidth-1:0] total_q_q38;

  always_ff @(posedge clk) begin
    if (valid_q[ContribOffset]) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int h = 0; h < Cpgs / 2; h++) begin
          pair_i_q36[l][h] <= PairWidth'($signed(
              contrib_i_q35[2*h][l]
          )) + PairWidth'($signed(
              contrib_i_q35[2*h+1][l]
          ));
          pair_q_q36[l][h] <= PairWidth'($signed(
              contrib_q_q35[2*h][l]
          )) + PairWidth'($signed(
              contrib_q_q35[2*h+1][l]
          ));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ContribOffset+1]) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int h = 0; h < Cpgs / 4; h++) begin
          quad_i_q37[l][h] <= QuadWidth'($signed(
              pair_i_q36[l][2*h]
          )) + QuadWidth'($signed(
              pair_i_q36[l][2*h+1]
          ));
          quad_q_q37[l][h] <= QuadWidth'($signed(
              pair_q_q36[l][2*h]
          )) + QuadWidth'($signed(
              pair_q_q36[l][2*h+1]
          ));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[ContribOffset+2]) begin
      for (int l = 0; l < Lanes; l++) begin
        total_i_q38[l] <= TotalWidth'($signed(
            quad_i_q37[l][0]
        )) + TotalWidth'($signed(
            quad_i_q37[l][1]
        ));
        total_q_q38[l] <= TotalWidth'($signed(
            quad_q_q37[l][0]
        )) + TotalWidth'($signed(
            quad_q_q37[l][1]
        ));
      end
    end
  end

  // Subtract and saturate, a disabled beat passes the delayed samples
  lbg_beat_t out_q39;

  always_ff @(posedge clk) begin
    if (valid_q[SumOffset]) begin
      for (int l = 0; l < Lanes; l++) begin
        if (enable_q[SumOffset]) begin
          out_q39[l].i <= clamp_output(
              OutWidth'(delayed_q[SumOffset][l].i) - OutWidth'($signed(total_i_q38[l]))
          );
          out_q39[l].q <= clamp_output(
              OutWidth'(delayed_q[SumOffset][l].q) - OutWidth'($signed(total_q_q38[l]))
          );
        end else begin
          out_q39[l] <= delayed_q[SumOffset][l];
        end
      end
    end
  end

  assign stage_cfr_valid = valid_q[StageLatency];
  assign stage_cfr_data  = out_q39;

endmodule
