// Equalizer of the observation model
//
// Five complex taps of the capture's chain and port filter the observation of every reader
// beat in a fixed pipeline of EqLatency clocks, which the reader credits, and x and u travel
// beside it unchanged. Each term of the products is cut to 28 bits before a three-level adder
// tree, and the sum is rounded and saturated to 16 bits in the last two stages.
module lbg_obs_equalizer
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  lbg_eq_taps_t   model_equalizer_taps,
    input  lbg_eq_in_t     model_equalizer_beat,
    output lbg_pass_beat_t equalizer_model_beat
);

  localparam int unsigned WideWidth = 40;
  localparam int unsigned ProductWidth = 2 * SampleWidth;
  localparam int unsigned SumWidth = 32;
  localparam int unsigned EqDrop = 3;
  localparam int unsigned EqRoundDrop = 11;
  localparam int unsigned EqRoundWidth = SumWidth - EqRoundDrop;
  localparam logic signed [SumWidth-1:0] EqRound = SumWidth'(1) <<< (EqRoundDrop - 1);

  typedef logic signed [WideWidth-1:0] wide_t;

  typedef struct packed {
    logic    first;
    logic    last;
    lbg_iq_t x;
    lbg_iq_t u;
  } side_t;

  function automatic logic signed [SampleWidth-1:0] sat_sample(input wide_t value);
    if (value > wide_t'(32767)) return 16'sh7FFF;
    if (value < -wide_t'(32768)) return 16'sh8000;
    return value[SampleWidth-1:0];
  endfunction

  // Unpacked, because an element of a packed array would lose its sign
  logic signed [ProductWidth-1:0] eq_ii_s1_q[EqTaps];
  logic signed [ProductWidth-1:0] eq_qq_s1_q[EqTaps];
  logic signed [ProductWidth-1:0] eq_iq_s1_q[EqTaps];
  logic signed [ProductWidth-1:0] eq_qi_s1_q[EqTaps];
  logic signed [SumWidth-1:0] eq_tap_i_s2_q[EqTaps];
  logic signed [SumWidth-1:0] eq_tap_q_s2_q[EqTaps];
  logic signed [SumWidth-1:0] eq_part_i_s3_q[3];
  logic signed [SumWidth-1:0] eq_part_q_s3_q[3];
  logic signed [SumWidth-1:0] eq_part_i_s4_q[2];
  logic signed [SumWidth-1:0] eq_part_q_s4_q[2];
  logic signed [SumWidth-1:0] eq_sum_i_s5_q;
  logic signed [SumWidth-1:0] eq_sum_q_s5_q;
  logic signed [EqRoundWidth-1:0] eq_round_i_s6_q;
  logic signed [EqRoundWidth-1:0] eq_round_q_s6_q;
  lbg_iq_t eq_out_s7_q;
  logic [EqLatency:1] eq_valid_q;
  side_t [EqLatency:1] eq_side_q;

  // Products
  always_ff @(posedge clk) begin
    for (int k = 0; k < EqTaps; k++) begin
      eq_ii_s1_q[k] <= model_equalizer_beat.o[k].i * model_equalizer_taps[k].i;
      eq_qq_s1_q[k] <= model_equalizer_beat.o[k].q * model_equalizer_taps[k].q;
      eq_iq_s1_q[k] <= model_equalizer_beat.o[k].i * model_equalizer_taps[k].q;
      eq_qi_s1_q[k] <= model_equalizer_beat.o[k].q * model_equalizer_taps[k].i;
    end
  end

  // Complex tap products, each term cut to 28 bits
  always_ff @(posedge clk) begin
    for (int k = 0; k < EqTaps; k++) begin
      eq_tap_i_s2_q[k] <= SumWidth'(eq_ii_s1_q[k] >>> EqDrop) - SumWidth'(eq_qq_s1_q[k] >>> EqDrop);
      eq_tap_q_s2_q[k] <= SumWidth'(eq_iq_s1_q[k] >>> EqDrop) + SumWidth'(eq_qi_s1_q[k] >>> EqDrop);
    end
  end

  // Adder tree
  always_ff @(posedge clk) begin
    eq_part_i_s3_q[0] <= eq_tap_i_s2_q[0] + eq_tap_i_s2_q[1];
    eq_part_i_s3_q[1] <= eq_tap_i_s2_q[2] + eq_tap_i_s2_q[3];
    eq_part_i_s3_q[2] <= eq_tap_i_s2_q[4];
    eq_part_q_s3_q[0] <= eq_tap_q_s2_q[0] + eq_tap_q_s2_q[1];
    eq_part_q_s3_q[1] <= eq_tap_q_s2_q[2] + eq_tap_q_s2_q[3];
    eq_part_q_s3_q[2] <= eq_tap_q_s2_q[4];

    eq_part_i_s4_q[0] <= eq_part_i_s3_q[0] + eq_part_i_s3_q[1];
    eq_part_i_s4_q[1] <= eq_part_i_s3_q[2];
    eq_part_q_s4_q[0] <= eq_part_q_s3_q[0] + eq_part_q_s3_q[1];
    eq_part_q_s4_q[1] <= eq_part_q_s3_q[2];

    eq_sum_i_s5_q <= eq_part_i_s4_q[0] + eq_part_i_s4_q[1];
    eq_sum_q_s5_q <= eq_part_q_s4_q[0] + eq_part_q_s4_q[1];
  end

  // Round and saturate
  always_ff @(posedge clk) begin
    eq_round_i_s6_q <= EqRoundWidth'((eq_sum_i_s5_q + EqRound) >>> EqRoundDrop);
    eq_round_q_s6_q <= EqRoundWidth'((eq_sum_q_s5_q + EqRound) >>> EqRoundDrop);
    eq_out_s7_q.i   <= sat_sample(wide_t'(eq_round_i_s6_q));
    eq_out_s7_q.q   <= sat_sample(wide_t'(eq_round_q_s6_q));
  end

  // Beat flags and reference samples alongside
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_valid_q <= '0;
    end else begin
      eq_valid_q <= {eq_valid_q[EqLatency-1:1], model_equalizer_beat.valid};
    end
  end

  always_ff @(posedge clk) begin
    eq_side_q[1].first <= model_equalizer_beat.first;
    eq_side_q[1].last <= model_equalizer_beat.last;
    eq_side_q[1].x <= model_equalizer_beat.x;
    eq_side_q[1].u <= model_equalizer_beat.u;
    for (int s = 2; s <= EqLatency; s++) begin
      eq_side_q[s] <= eq_side_q[s-1];
    end
  end

  always_comb begin
    equalizer_model_beat.valid = eq_valid_q[EqLatency];
    equalizer_model_beat.first = eq_side_q[EqLatency].first;
    equalizer_model_beat.last = eq_side_q[EqLatency].last;
    equalizer_model_beat.x = eq_side_q[EqLatency].x;
    equalizer_model_beat.u = eq_side_q[EqLatency].u;
    equalizer_model_beat.o = eq_out_s7_q;
  end

endmodule
