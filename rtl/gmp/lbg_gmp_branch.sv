// One GMP branch: working-LUT RAMs, gain interpolation and the complex product
//
// Every lane of the branch owns one 64-entry working-LUT RAM in each half of the ping-pong
// set. A sample reads one entry, forms G = B + frac * S / 256 and multiplies its delayed data
// by G. We hand the product to the actuator's adder tree split at the rounding point, high
// part above bit 14 and low part below it, so no add downstream is wider than 25 bits.
module lbg_gmp_branch
  import lbg_pkg::*;
#(
    localparam int unsigned NumHalves = 2,
    localparam int unsigned RoundShift = 14,
    localparam int unsigned GainWidth = SampleWidth + 2,
    localparam int unsigned ProductWidth = SampleWidth + GainWidth,
    localparam int unsigned HighWidth = ProductWidth - RoundShift + 1,
    localparam int unsigned LowWidth = RoundShift + 1
) (
    input logic clk,

    input logic          [    NumHalves-1:0] act_branch_write_en,
    input logic          [LutIndexWidth-1:0] act_branch_write_entry,
    input lbg_lut_word_t                     act_branch_write_word,

    input logic      [NumHalves-1:0][   Lanes-1:0] act_branch_read_en_s24,
    input logic      [    Lanes-1:0][MagWidth-1:0] act_branch_mag_s24,
    input lbg_beat_t                               act_branch_x_s24,

    output logic [Lanes-1:0][HighWidth-1:0] branch_act_i_high_s30,
    output logic [Lanes-1:0][ LowWidth-1:0] branch_act_i_low_s30,
    output logic [Lanes-1:0][HighWidth-1:0] branch_act_q_high_s30,
    output logic [Lanes-1:0][ LowWidth-1:0] branch_act_q_low_s30
);

  localparam int unsigned SlopeProductWidth = LutFracWidth + 1 + SampleWidth;
  localparam int unsigned GainShift = 8;
  localparam int unsigned GainSumWidth = SlopeProductWidth + 1;
  localparam logic [GainShift-1:0] GainRoundBias = GainShift'(1 << (GainShift - 1));

  // Interpolation terms of one component
  typedef struct packed {
    logic signed [SlopeProductWidth-1:0] q;
    logic signed [SlopeProductWidth-1:0] i;
  } slope_product_t;

  typedef struct packed {
    logic signed [GainWidth-1:0] q;
    logic signed [GainWidth-1:0] i;
  } gain_t;

  typedef struct packed {
    logic signed [ProductWidth-1:0] i_i;
    logic signed [ProductWidth-1:0] q_q;
    logic signed [ProductWidth-1:0] i_q;
    logic signed [ProductWidth-1:0] q_i;
  } product_t;

  lbg_lut_word_t  [NumHalves-1:0][       Lanes-1:0] ram_branch_word_s25;

  logic           [    Lanes-1:0]                   half_s25;
  logic           [    Lanes-1:0][LutFracWidth-1:0] frac_s25;
  logic           [    Lanes-1:0][LutFracWidth-1:0] frac_s26;
  lbg_lut_word_t  [    Lanes-1:0]                   word_s26;
  slope_product_t [    Lanes-1:0]                   slope_product_s27;
  lbg_iq_t        [    Lanes-1:0]                   base_s27;
  gain_t          [    Lanes-1:0]                   gain_s28;
  lbg_beat_t                                        x_s25;
  lbg_beat_t                                        x_s26;
  lbg_beat_t                                        x_s27;
  lbg_beat_t                                        x_s28;
  product_t       [    Lanes-1:0]                   product_s29;

  // Working-LUT RAMs
  for (genvar half = 0; half < NumHalves; half++) begin : g_half
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      lbg_ram_1r1w #(
          .Depth(LutEntries),
          .Width($bits(lbg_lut_word_t))
      ) u_lut (
          .clk       (clk),
          .write_en  (act_branch_write_en[half]),
          .write_addr(act_branch_write_entry),
          .write_data(act_branch_write_word),
          .read_en   (act_branch_read_en_s24[half][lane]),
          .read_addr (act_branch_mag_s24[lane][MagWidth-1-:LutIndexWidth]),
          .read_data (ram_branch_word_s25[half][lane])
      );
    end
  end

  // Read alignment
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      half_s25[lane] <= act_branch_read_en_s24[1][lane];
      frac_s25[lane] <= act_branch_mag_s24[lane][LutFracWidth-1:0];
    end
    x_s25 <= act_branch_x_s24;
  end

  // RAM output register
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      word_s26[lane] <= ram_branch_word_s25[half_s25[lane]][lane];
    end
    frac_s26 <= frac_s25;
    x_s26    <= x_s25;
  end

  // Fraction times halved slope
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      slope_product_s27[lane].i <= $signed({1'b0, frac_s26[lane]}) * word_s26[lane].slope.i;
      slope_product_s27[lane].q <= $signed({1'b0, frac_s26[lane]}) * word_s26[lane].slope.q;
      base_s27[lane] <= word_s26[lane].base;
    end
    x_s27 <= x_s26;
  end

  // Gain, rounded into the base
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      gain_s28[lane].i <= GainWidth'((GainSumWidth'(slope_product_s27[lane].i)
          + GainSumWidth'($signed(
          {base_s27[lane].i, GainRoundBias}
      ))) >>> GainShift);
      gain_s28[lane].q <= GainWidth'((GainSumWidth'(slope_product_s27[lane].q)
          + GainSumWidth'($signed(
          {base_s27[lane].q, GainRoundBias}
      ))) >>> GainShift);
    end
    x_s28 <= x_s27;
  end

  // Real products
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      product_s29[lane].i_i <= x_s28[lane].i * gain_s28[lane].i;
      product_s29[lane].q_q <= x_s28[lane].q * gain_s28[lane].q;
      product_s29[lane].i_q <= x_s28[lane].i * gain_s28[lane].q;
      product_s29[lane].q_i <= x_s28[lane].q * gain_s28[lane].i;
    end
  end

  // Complex combine in high and low parts. The subtracted product enters inverted in both
  // parts, and its +1 is the carry into the low add.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      branch_act_i_high_s30[lane] <= HighWidth'($signed(
          product_s29[lane].i_i[ProductWidth-1:RoundShift]
      )) + HighWidth'($signed(
          ~product_s29[lane].q_q[ProductWidth-1:RoundShift]
      ));
      branch_act_i_low_s30[lane] <= LowWidth'(product_s29[lane].i_i[RoundShift-1:0])
          + {1'b0, ~product_s29[lane].q_q[RoundShift-1:0]} + LowWidth'(1);
      branch_act_q_high_s30[lane] <= HighWidth'($signed(
          product_s29[lane].i_q[ProductWidth-1:RoundShift]
      )) + HighWidth'($signed(
          product_s29[lane].q_i[ProductWidth-1:RoundShift]
      ));
      branch_act_q_low_s30[lane] <= LowWidth'(product_s29[lane].i_q[RoundShift-1:0])
          + LowWidth'(product_s29[lane].q_i[RoundShift-1:0]);
    end
  end

endmodule
