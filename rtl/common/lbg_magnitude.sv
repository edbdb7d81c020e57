// Pipelined magnitude min(isqrt(I^2 + Q^2), 32767) of a complex sample.
// After the squares and their sum, a restoring square root settles one result bit per stage
// from the most significant down, so every stage is one narrow compare and subtract. Padding
// stages bring the depth to MagLatency before the final clamp.
module lbg_magnitude
  import lbg_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   advance,
    input  lbg_iq_t                in_data,
    output logic    [MagWidth-1:0] out_mag
);

  localparam int unsigned SquareWidth = 2 * SampleWidth - 1;
  localparam int unsigned SumWidth = 2 * SampleWidth;
  localparam int unsigned RootWidth = SampleWidth;
  localparam int unsigned RemWidth = RootWidth + 3;
  localparam int unsigned RootStages = RootWidth;
  localparam int unsigned FrontStages = 3;
  localparam int unsigned PadStages = MagLatency - FrontStages - RootStages - 1;
  localparam logic [RootWidth-1:0] MagMax = RootWidth'((1 << MagWidth) - 1);

  // Input register
  lbg_iq_t in_data_q1;

  always_ff @(posedge clk) begin
    if (advance) begin
      in_data_q1 <= in_data;
    end
  end

  // Squares
  logic [SquareWidth-1:0] square_i_q2;
  logic [SquareWidth-1:0] square_q_q2;

  always_ff @(posedge clk) begin
    if (advance) begin
      square_i_q2 <= SquareWidth'(in_data_q1.i * in_data_q1.i);
      square_q_q2 <= SquareWidth'(in_data_q1.q * in_data_q1.q);
    end
  end

  // Sum of squares
  logic [SumWidth-1:0] power_q3;

  always_ff @(posedge clk) begin
    if (advance) begin
      power_q3 <= SumWidth'(square_i_q2) + SumWidth'(square_q_q2);
    end
  end

  // Root bits, most significant first
  logic [RootStages:0][ SumWidth-1:0] radicand_s;
  logic [RootStages:0][ RemWidth-1:0] remainder_s;
  logic [RootStages:0][RootWidth-1:0] root_s;

  assign radicand_s[0] = power_q3;
  assign remainder_s[0] = '0;
  assign root_s[0] = '0;

  for (genvar s = 0; s < RootStages; s++) begin : g_root
    logic [RemWidth-1:0] shifted_d;
    logic [RemWidth-1:0] trial_d;
    logic                fits_d;

    // Bring down the next two radicand bits and try root bit one
    assign shifted_d = {remainder_s[s][RemWidth-3:0], radicand_s[s][SumWidth-1-:2]};
    assign trial_d = RemWidth'({root_s[s][RootWidth-2:0], 2'b01});
    assign fits_d = (shifted_d >= trial_d);

    always_ff @(posedge clk) begin
      if (advance) begin
        radicand_s[s+1]  <= radicand_s[s] << 2;
        remainder_s[s+1] <= fits_d ? shifted_d - trial_d : shifted_d;
        root_s[s+1]      <= {root_s[s][RootWidth-2:0], fits_d};
      end
    end
  end

  // Padding stages
  logic [PadStages:0][RootWidth-1:0] pad_s;

  assign pad_s[0] = root_s[RootStages];

  for (genvar s = 0; s < PadStages; s++) begin : g_pad
    always_ff @(posedge clk) begin
      if (advance) begin
        pad_s[s+1] <= pad_s[s];
      end
    end
  end

  // Clamp at full scale
  logic [MagWidth-1:0] mag_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      mag_q <= (pad_s[PadStages] > MagMax) ? MagMax[MagWidth-1:0] : pad_s[PadStages][MagWidth-1:0];
    end
  end

  assign out_mag = mag_q;

  // The pipeline holds no control state, so the reset is not used
  logic unused_reset;
  logic [SumWidth-1:0] unused_radicand;
  logic [RemWidth-1:0] unused_remainder;

  assign unused_reset = rst_n;
  assign unused_radicand = radicand_s[RootStages];
  assign unused_remainder = remainder_s[RootStages];

endmodule
